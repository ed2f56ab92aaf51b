// =============================================================================
// tests_xc.cpp : inter-cluster link tests
// =============================================================================

#include <algorithm>
#include <initializer_list>
#include <utility>

#include "tb_test.h"
#include "tb_world.h"
#include "tb_xc.h"

using namespace tb;
using model::Action;

namespace {

constexpr int kLogTimeout = 4;
constexpr int kLogBadAck  = 8;

// =============================================================================
// Traffic
// =============================================================================

// Random translations on the given harts until stopped
void start_traffic(World& world, const Scene& scene, uint32_t harts, double rate) {
  Env& env = world.env;
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      CorePort& core = env.core(hart, port);
      if (!(harts >> hart & 1)) {
        core.source = nullptr;
        continue;
      }
      core.rate = rate;
      core.source = [&env, &scene, port](XlateReq& req) {
        req.va = scene.pages[env.random(0, scene.pages.size() - 1)] + (env.random(0, 511) << 3);
        req.access = port == kItlb ? kFetch : (env.chance(0.3) ? kStore : kLoad);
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
}

// =============================================================================
// Requests and the error log
// =============================================================================

model::TargetMask targets_of(const World& world, uint32_t local,
                             std::initializer_list<std::pair<int, uint32_t>> remote) {
  model::TargetMask mask = world.own_targets(local);
  for (const auto& entry : remote) {
    for (int hart = 0; hart < kClusterHarts; ++hart) {
      if (entry.second >> hart & 1) model::set_target(mask, kClusterHarts * entry.first + hart);
    }
  }
  return mask;
}

void add_cluster(model::TargetMask& mask, int cluster, uint32_t harts) {
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (harts >> hart & 1) model::set_target(mask, kClusterHarts * cluster + hart);
  }
}

uint64_t doorbell_to_completion(const Shootdown& shootdown) {
  return shootdown.completion_aw_cycle - shootdown.doorbell_cycle;
}

// The timeout entry of a request, naming the clusters whose targets timed out
void expect_timeout_entry(World& world, const std::vector<uint64_t>& entries, const Shootdown& shootdown,
                          uint32_t clusters) {
  for (uint64_t entry : entries) {
    if (int(entry >> 60) != kLogTimeout || (entry & 0xFFFF) != shootdown.seq) continue;
    if (int(entry >> 56 & 0xF) != shootdown.initiator || (entry >> 24 & 0xFF) != clusters) {
      world.env.fail(format("timeout entry 0x%016llx, expected hart %d and clusters 0x%02x",
                            (unsigned long long)entry, shootdown.initiator, clusters));
    }
    return;
  }
  world.env.fail(format("no timeout entry for request %u", unsigned(shootdown.seq)));
}

// Fields of a late-ACK entry; reason is a mask of the reasons allowed
void expect_bad_ack_entry(World& world, uint64_t entry, uint32_t clusters, unsigned reasons) {
  const unsigned cluster = entry >> 17 & 7;
  const unsigned reason = entry >> 20 & 3;
  if (int(entry >> 60) != kLogBadAck || (entry >> 56 & 0xF) != 0 || !(clusters >> cluster & 1) ||
      !(reasons >> reason & 1) || (entry >> 22 & ((1ull << 34) - 1)) != 0) {
    world.env.fail(format("late-ACK entry 0x%016llx: expected a cluster of mask 0x%02x, a reason of mask 0x%x",
                          (unsigned long long)entry, clusters, reasons));
  }
}

// Every target of a cluster has the given status
void expect_cluster_status(World& world, const Shootdown& shootdown, int cluster, uint32_t harts, uint8_t status) {
  const uint8_t* vector = shootdown.status_bytes.data();
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (!(harts >> hart & 1)) continue;
    const uint8_t seen = model::status_of(vector, kClusterHarts * cluster + hart);
    if (seen != status) {
      world.env.fail(format("request %u: hart %d of cluster %d has status %u, expected %u", unsigned(shootdown.seq),
                            hart, cluster, unsigned(seen), unsigned(status)));
    }
  }
}

PeerConfig silent_peer() {
  PeerConfig cfg;
  cfg.kind = PeerKind::Silent;
  return cfg;
}

uint32_t random_harts(Env& env, uint32_t allowed) {
  uint32_t harts = 0;
  while (harts == 0) harts = static_cast<uint32_t>(env.random(0, 0xFFFF)) & allowed;
  return harts;
}

// =============================================================================
// Late-ACK counter against the link model
// =============================================================================

constexpr int kLateCounter = 7;

// ACK_DROPPED from a quiet point on, checked against the ACKs that the model expects dropped
class LateAcks {
 public:
  LateAcks(World& world, XcFabric& fabric) : world_(world), fabric_(fabric) { start(); }

  void start() {
    fabric_.wait_quiet(20000);
    world_.env.run(16);
    world_.select_counter(kLateCounter, cnt_select(kEvAckDropped, 0));
    world_.env.run(16);
    base_ = world_.read_counter(kLateCounter);
    late_ = fabric_.late_acks;
    unsure_ = fabric_.late_acks_unsure;
  }

  // Counted after the link has drained; returns the count
  int check(const char* when) {
    fabric_.wait_quiet(40000);
    world_.env.run(16);
    const int seen = static_cast<int>(world_.read_counter(kLateCounter) - base_);
    const int least = fabric_.late_acks - late_;
    const int most = least + fabric_.late_acks_unsure - unsure_;
    if (seen < least || seen > most) {
      world_.env.fail(format("%s: ACK_DROPPED counted %d, expected %d to %d", when, seen, least, most));
    }
    return seen;
  }

 private:
  World& world_;
  XcFabric& fabric_;
  uint64_t base_ = 0;
  int late_ = 0;
  int unsure_ = 0;
};

void reset_block(World& world, int cycles) {
  world.env.assert_reset(true);
  world.note_reset();
  world.env.run(cycles);
  world.env.assert_reset(false);
  world.env.run(kResetRelease);
}

}  // namespace

// =============================================================================
// Local harts and several normal peers
// =============================================================================

TB_TEST(xc_multi_peer) {
  PeerConfig partly_offline;
  partly_offline.online = 0xF0FF;
  Bench bench = make_bench(env, {{2, partly_offline}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);

  // Every peer at once, then random subsets of clusters and harts
  model::TargetMask every = world.own_targets(local);
  for (int cluster = 1; cluster < kClusters; ++cluster) add_cluster(every, cluster, 0xFFFF);
  scene.remap(0);
  int index = ring_checked(world, 0, every, {World::addr_action(scene.pages[0], 1)});
  world.wait_complete(index, 5000);
  expect_cluster_status(world, world.shootdowns[index], 1, 0xFFFF, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[index], 2, 0x0F00, model::ST_SKIPPED);
  expect_cluster_status(world, world.shootdowns[index], 2, 0xF0FF, model::ST_DONE);
  report_figure("xc_every_peer_doorbell_to_completion", double(doorbell_to_completion(world.shootdowns[index])),
                "cycles");

  for (int round = 1; round < 8; ++round) {
    model::TargetMask mask = world.own_targets(random_harts(env, local));
    int clusters = 0;
    for (int cluster = 1; cluster < kClusters; ++cluster) {
      if (env.chance(0.5) || (cluster == kClusters - 1 && clusters < 2)) {
        add_cluster(mask, cluster, random_harts(env, 0xFFFF));
        ++clusters;
      }
    }
    scene.remap(round);
    index = ring_checked(world, round % kNumHarts, mask, {World::addr_action(scene.pages[round], 1)});
    world.wait_complete(index, 5000);
    for (int cluster = 1; cluster < kClusters; ++cluster) {
      const XcFabric::RemoteTrack* track = fabric.track(index, cluster);
      if (track && track->ack_delivered == 0) env.fail(format("cluster %d never answered request %d", cluster, index));
    }
  }
  scene.warm(local);

  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}

// =============================================================================
// A silent cluster holds up only its own targets
// =============================================================================

TB_TEST(xc_silent_peer) {
  PeerConfig steady;
  steady.ack_delay_min = steady.ack_delay_max = 20;
  Bench bench = make_bench(env, {{1, steady}, {2, steady}, {3, silent_peer()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(2000);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  const std::vector<Action> actions{World::addr_action(scene.pages[0], 1)};

  // Latency of a request to cluster 1 with nothing blocked
  int index = ring_checked(world, 0, targets_of(world, local, {{1, 0x0101}}), actions);
  world.wait_complete(index, 3000);
  const uint64_t normal = doorbell_to_completion(world.shootdowns[index]);
  const uint64_t bound = 2 * normal + 100;
  report_figure("xc_remote_request_latency", double(normal), "cycles");

  // A request to the silent cluster, then others behind it
  const int blocked = ring_checked(world, 1 % kNumHarts, targets_of(world, local, {{3, 0x0003}, {1, 0x0100}}), actions);
  const int remote = ring_checked(world, 2 % kNumHarts, targets_of(world, local, {{1, 0x8001}}), actions);
  const int own = ring_checked(world, 3 % kNumHarts, targets_of(world, local, {}), actions);
  world.wait_complete(remote, 3000);
  world.wait_complete(own, 3000);
  for (int later : {remote, own}) {
    const uint64_t latency = doorbell_to_completion(world.shootdowns[later]);
    if (latency > bound) {
      env.fail(format("request %u behind a blocked one took %llu cycles, bound %llu",
                      unsigned(world.shootdowns[later].seq),
                      (unsigned long long)latency, (unsigned long long)bound));
    }
    if (world.shootdowns[blocked].completed) env.fail("blocked request completed before the ones behind it");
  }
  world.wait_complete(blocked, 5000);
  const Shootdown& first = world.shootdowns[blocked];
  expect_cluster_status(world, first, 3, 0x0003, model::ST_TIMEOUT);
  expect_cluster_status(world, first, 1, 0x0100, model::ST_DONE);
  if (doorbell_to_completion(first) < 2000 || doorbell_to_completion(first) > 2000 + 35 + bound) {
    env.fail(format("blocked request completed %llu cycles after its doorbell, expected SD_TIMEOUT 2000 to %llu",
                    (unsigned long long)doorbell_to_completion(first), (unsigned long long)(2000 + 35 + bound)));
  }
  std::vector<uint64_t> entries = drain_log(world);
  expect_timeout_entry(world, entries, first, 1u << 3);
  if (entries.size() != 1) env.fail(format("error log holds %zu entries, expected 1", entries.size()));

  // A second request to the blocked cluster does not stall the others either
  const int again = ring_checked(world, 0, targets_of(world, local, {{3, 0x8000}, {2, 0x00F0}}), actions);
  const int other = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{2, 0x0001}}), actions);
  const int local_only = ring_checked(world, 2 % kNumHarts, targets_of(world, local, {}), actions);
  world.wait_complete(other, 3000);
  world.wait_complete(local_only, 3000);
  for (int later : {other, local_only}) {
    if (doorbell_to_completion(world.shootdowns[later]) > bound) {
      env.fail("request behind the second blocked one was held up");
    }
  }
  world.wait_complete(again, 5000);
  expect_cluster_status(world, world.shootdowns[again], 3, 0x8000, model::ST_TIMEOUT);
  expect_cluster_status(world, world.shootdowns[again], 2, 0x00F0, model::ST_DONE);
  entries = drain_log(world);
  expect_timeout_entry(world, entries, world.shootdowns[again], 1u << 3);
  if (fabric.peer(3).reqs_taken != 0) env.fail("the silent cluster was sent a REQ");

  // An ACK from the cluster whose HELLO_ACK never came is dropped and logged, reason 0
  XcMessage stray;
  stray.type = kXcAck;
  stray.src = 3;
  stray.dst = fabric.cluster;
  stray.seq = world.shootdowns[again].seq;
  fabric.inject_raw(3, kVcAck, stray.flits(), {3});
  fabric.wait_quiet(1000);
  env.run(20);
  entries = drain_log(world);
  if (entries.size() != 1) {
    env.fail(format("error log holds %zu entries after a stray ACK, expected 1", entries.size()));
  }
  expect_bad_ack_entry(world, entries[0], 1u << 3, 1u << 0);
}

// =============================================================================
// Slow peers, credit backpressure and a third request waiting for a tracker
// =============================================================================

TB_TEST(xc_slow_backpressure) {
  Bench bench = make_bench(env, {{1, slow_peer(100, 900)},
                                 {2, slow_peer(100, 900)},
                                 {3, slow_peer(300, 1500)},
                                 {4, slow_peer(50, 600)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.credit_delay_min = 1;
  fabric.credit_delay_max = 40;
  fabric.latency_min = 5;
  fabric.latency_max = 60;
  fabric.rx_gap = 0.4;
  fabric.set_timeout(30000);
  env.axi().cfg.latency_min = 20;
  env.axi().cfg.latency_max = 80;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  start_traffic(world, scene, local, 0.3);

  // Every request has cluster 1 among its targets, with eight actions to stretch the REQs
  std::vector<int> indices;
  for (int request = 0; request < 16; ++request) {
    model::TargetMask mask = world.own_targets(random_harts(env, local));
    add_cluster(mask, 1, random_harts(env, 0xFFFF));
    for (int cluster = 2; cluster <= 4; ++cluster) {
      if (env.chance(0.6)) add_cluster(mask, cluster, random_harts(env, 0xFFFF));
    }
    std::vector<Action> actions;
    const int count = request % 3 == 0 ? 8 : int(env.random(1, 3));
    for (int action = 0; action < count; ++action) {
      actions.push_back(World::addr_action(scene.pages[env.random(0, scene.pages.size() - 1)], 1));
    }
    indices.push_back(ring_checked(world, request % kNumHarts, mask, actions));
    env.run(env.random(0, 40));
  }
  world.wait_all_complete(60000);
  stop_traffic(world);
  world.drain();

  for (int index : indices) {
    for (int cluster = 1; cluster <= 4; ++cluster) {
      const XcFabric::RemoteTrack* track = fabric.track(index, cluster);
      const bool targeted = model::target_bit(world.shootdowns[index].request.targets, kClusterHarts * cluster) ||
                            track != nullptr;
      if (targeted && (!track || track->ack_delivered == 0)) {
        env.fail(format("request %u to cluster %d completed without its ACK", unsigned(world.shootdowns[index].seq),
                        cluster));
      }
    }
  }
  if (fabric.peer(1).reqs_taken != 16) {
    env.fail(format("cluster 1 took %d REQs, expected 16", fabric.peer(1).reqs_taken));
  }
  if (fabric.max_per_destination != kTrackers) {
    env.fail(format("at most %d requests were held by one peer, expected %d", fabric.max_per_destination, kTrackers));
  }
  report_figure("xc_slow_peers_last_completion", double(env.cycle()), "cycles");
  report_figure("xc_slow_peers_empty_cycles_with_credit", double(fabric.flit_gaps), "cycles");
  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}

// =============================================================================
// An ACK that arrives after its request timed out
// =============================================================================

TB_TEST(xc_late_ack) {
  Bench bench = make_bench(env, {{2, slow_peer(4000, 4000)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(3000);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  const std::vector<Action> actions{World::addr_action(scene.pages[1], 1)};

  // Times out; its tracker stays held until the ACK
  const int late = ring_checked(world, 0, targets_of(world, local, {{2, 0x000F}}), actions);
  world.wait_complete(late, 6000);
  expect_cluster_status(world, world.shootdowns[late], 2, 0x000F, model::ST_TIMEOUT);
  std::vector<uint64_t> entries = drain_log(world);
  expect_timeout_entry(world, entries, world.shootdowns[late], 1u << 2);

  // The next request takes the other tracker and is answered after the late ACK has come
  PeerConfig changed = slow_peer(2000, 2000);
  changed.online = 0xFFFE;
  fabric.configure(2, changed);
  const int next = ring_checked(world, 1 % kNumHarts, targets_of(world, local, {{2, 0x000F}}), actions);
  const XcFabric::RemoteTrack* first = nullptr;
  env.run_until([&] { return (first = fabric.track(late, 2)) && first->ack_seen != 0; }, 5000, "the late ACK");
  if (world.shootdowns[next].completed) {
    env.fail("the request after the timed-out one completed before the late ACK came");
  }
  world.wait_complete(next, 5000);
  expect_cluster_status(world, world.shootdowns[next], 2, 0x0001, model::ST_SKIPPED);
  expect_cluster_status(world, world.shootdowns[next], 2, 0x000E, model::ST_DONE);
  const XcFabric::RemoteTrack* second = fabric.track(next, 2);
  if (!first || !second || first->tracker == second->tracker) env.fail("both requests used one tracker");
  entries = drain_log(world);
  if (count_kind(entries, kLogBadAck) != 1 || entries.size() != 1) {
    env.fail(format("error log holds %zu entries, %d of them for the late ACK, expected exactly that one",
                    entries.size(), count_kind(entries, kLogBadAck)));
  }
  expect_bad_ack_entry(world, entries[0], 1u << 2, 1u << 3);
  if ((entries[0] & 0xFFFF) != world.shootdowns[late].seq || int(entries[0] >> 16 & 1) != first->tracker) {
    env.fail(format("late-ACK entry 0x%016llx does not name request %u on tracker %d", (unsigned long long)entries[0],
                    unsigned(world.shootdowns[late].seq), first->tracker));
  }

  // Both trackers free again
  fabric.configure(2, PeerConfig());
  const int third = ring_checked(world, 0, targets_of(world, 0, {{2, 0x0003}}), actions);
  const int fourth = ring_checked(world, 0, targets_of(world, 0, {{2, 0x0030}}), actions);
  world.wait_complete(third, 3000);
  world.wait_complete(fourth, 3000);
  expect_cluster_status(world, world.shootdowns[fourth], 2, 0x0030, model::ST_DONE);
}

// =============================================================================
// Unmatched, doubled and wrong-sequence ACKs
// =============================================================================

TB_TEST(xc_bad_acks) {
  PeerConfig faulty;
  faulty.kind = PeerKind::Faulty;
  faulty.ack_delay_min = 10;
  faulty.ack_delay_max = 80;
  faulty.doubled_rate = 0.4;
  faulty.wrong_seq_rate = 0.4;
  faulty.unmatched_rate = 0.4;
  Bench bench = make_bench(env, {{1, faulty}, {5, faulty}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);

  int logged = 0;
  for (int round = 0; round < 14; ++round) {
    model::TargetMask mask = world.own_targets(random_harts(env, local));
    add_cluster(mask, 1, random_harts(env, 0xFFFF));
    if (env.chance(0.5)) add_cluster(mask, 5, random_harts(env, 0xFFFF));
    if (env.chance(0.5)) add_cluster(mask, 2, random_harts(env, 0xFFFF));
    const int first = ring_checked(world, round % kNumHarts, mask, {World::addr_action(scene.pages[round % 4], 1)});
    const int second = ring_checked(world, (round + 1) % kNumHarts, mask, {World::addr_action(scene.pages[0], 2)});
    world.wait_complete(first, 5000);
    world.wait_complete(second, 5000);
    fabric.wait_quiet(5000);
    env.run(50);
    const std::vector<uint64_t> entries = drain_log(world);
    for (uint64_t entry : entries) expect_bad_ack_entry(world, entry, (1u << 1) | (1u << 5), (1u << 1) | (1u << 2));
    logged += static_cast<int>(entries.size());
    if (logged != fabric.bad_acks()) {
      env.fail(format("%d faulty ACKs sent, %d logged", fabric.bad_acks(), logged));
    }
  }
  report_figure("xc_faulty_acks_logged", double(logged), "entries");
  if (logged < 10) env.fail(format("only %d faulty ACKs were sent", logged));
}

// =============================================================================
// A peer that resets in mid-traffic
// =============================================================================

TB_TEST(xc_peer_reset) {
  PeerConfig resetting = slow_peer(200, 600);
  resetting.kind = PeerKind::Resetting;
  Bench bench = make_bench(env, {{2, resetting}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(20000);
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  start_traffic(world, scene, local, 0.3);
  XcPeer& peer = fabric.peer(2);

  // Requests of the DUT held by the peer, and the peer's own in the DUT
  std::vector<int> before;
  for (int request = 0; request < 4; ++request) {
    before.push_back(ring_checked(world, request % kNumHarts, targets_of(world, local, {{2, 0x0F0F}, {1, 0x0001}}),
                                  {World::addr_action(scene.pages[request], 1)}));
  }
  for (int request = 0; request < 3; ++request) {
    fabric.issue(2, random_harts(env, local), {World::addr_action(scene.pages[4 + request], 1)}, request);
  }
  env.run_until([&] { return peer.busy_contexts() == kTrackers && peer.tracker_request[1] >= 0; }, 3000,
                "two REQs held by the peer");
  fabric.reset_peer(2);

  // The REQs the peer lost are sent again and complete from its ACKs
  world.wait_all_complete(20000);
  for (int index : before) {
    expect_cluster_status(world, world.shootdowns[index], 2, 0x0F0F, model::ST_DONE);
    expect_cluster_status(world, world.shootdowns[index], 1, 0x0001, model::ST_DONE);
  }
  if (fabric.resent_reqs < kTrackers) {
    env.fail(format("%d REQs were sent again after the HELLO, expected at least %d", fabric.resent_reqs, kTrackers));
  }
  env.run_until([&] { return peer.ready(); }, 3000, "HELLO_ACK to the reset peer");

  // The peer works again in both directions
  PeerConfig recovered;
  fabric.configure(2, recovered);
  std::vector<int> after;
  for (int request = 0; request < 3; ++request) {
    scene.remap(request);
    after.push_back(ring_checked(world, request % kNumHarts, targets_of(world, local, {{2, 0x00FF}}),
                                 {World::addr_action(scene.pages[request], 1)}));
    fabric.issue(2, random_harts(env, local), {World::addr_action(scene.pages[request], 1)}, 1);
  }
  world.wait_all_complete(10000);
  for (int index : after) expect_cluster_status(world, world.shootdowns[index], 2, 0x00FF, model::ST_DONE);
  fabric.wait_quiet(10000);
  stop_traffic(world);
  world.drain();
  for (const PeerRequest& request : peer.requests) {
    if (request.seq > 0x100 && !request.acked) {
      env.fail(format("request %u of the reset peer not acknowledged", unsigned(request.seq)));
    }
  }
  report_figure("xc_peer_reset_resent_reqs", double(fabric.resent_reqs), "REQs");
  int lost = 0;
  for (const PeerRequest& request : peer.requests) lost += request.dropped && request.sent != 0;
  report_figure("xc_peer_reset_own_requests_lost", double(lost), "requests");
  if (lost == 0) env.fail("the reset dropped none of the peer's own requests in flight");
  const std::vector<uint64_t> entries = drain_log(world);
  if (count_kind(entries, kLogTimeout) != 0) env.fail("a request timed out across the peer's reset");
}

// =============================================================================
// Requests from peers to the DUT's harts
// =============================================================================

TB_TEST(xc_remote_origin) {
  Bench bench = make_bench(env, {});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 16);
  const uint32_t all = world.all_harts_mask();
  const uint32_t offline = 1u << (kNumHarts - 1);
  const uint32_t online = all & ~offline;
  scene.warm(all);
  world.set_online(online);
  env.run(400);
  start_traffic(world, scene, online, 0.5);

  // Each round remaps two pages; a peer purges one and a local hart the other
  for (int round = 0; round < 12; ++round) {
    const int remote_page = (2 * round) % 16;
    const int local_page = (2 * round + 1) % 16;
    scene.remap(remote_page);
    scene.remap(local_page);
    const int peer = 1 + round % 3;

    // Every fourth names all sixteen hart numbers, also those the block does not have
    const uint32_t harts = round % 4 == 0 ? 0xFFFF : random_harts(env, all);
    std::vector<Action> remote_actions{World::addr_action(scene.pages[remote_page], 1)};
    if (round % 5 == 2) {
      for (int extra = 0; extra < 7; ++extra) {
        remote_actions.push_back(World::addr_action(scene.pages[env.random(0, scene.pages.size() - 1)], 1));
      }
    }
    fabric.issue(peer, harts, remote_actions, round % kClusterHarts);
    if (round % 3 == 0) {
      Action asid = World::asid_action(1);
      fabric.issue(1 + (round + 1) % 3, random_harts(env, all), {asid}, 0);
    }
    ring_checked(world, 1 + round % (kNumHarts - 2), targets_of(world, random_harts(env, all), {{peer, 0x0003}}),
                 {World::addr_action(scene.pages[local_page], 1)});

    // Hart 0 leaves and joins while requests from peers are in flight
    if (round == 5) world.set_online(online & ~1u);
    if (round == 8) world.set_online(online);
    env.run(env.random(50, 400));
  }
  world.wait_all_complete(20000);
  fabric.wait_quiet(20000);
  stop_traffic(world);
  world.drain();

  // Every page from every online hart; covered old translations fail the scoreboard
  scene.warm(online);
  int acked = 0;
  int skipped_offline = 0;
  for (int cluster = 1; cluster <= 3; ++cluster) {
    for (const PeerRequest& request : fabric.peer(cluster).requests) {
      acked += request.acked != 0;
      const unsigned status = request.status >> (2 * (kNumHarts - 1)) & 3;
      if (request.harts & offline) skipped_offline += status == model::ST_SKIPPED;
    }
  }
  report_figure("xc_remote_requests_acked", double(acked), "requests");
  if (skipped_offline == 0) env.fail("no ACK reported the offline hart as skipped");
  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}

// =============================================================================
// The DUT reset while its peers run
// =============================================================================

TB_TEST(xc_dut_reset) {
  Bench bench = make_bench(env, {{2, slow_peer(100, 700)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);

  for (int round = 0; round < 3; ++round) {
    fabric.set_timeout(20000);

    // Long transit in later rounds, so that messages are in flight across the reset
    fabric.latency_min = round == 0 ? 2 : 20;
    fabric.latency_max = round == 0 ? 10 : 120;
    start_traffic(world, scene, local, 0.5);
    for (int request = 0; request < 4; ++request) {
      ring_checked(world, request % kNumHarts, targets_of(world, local, {{1, 0x0011}, {2, 0x0F00}, {3, 0x8000}}),
                   {World::addr_action(scene.pages[request], 1)});
      fabric.issue(1 + request % 3, random_harts(env, local), {World::addr_action(scene.pages[request + 4], 1)}, 2);
    }
    env.run(env.random(100, 800));

    // Reset with REQs, ACKs and walks in flight
    env.assert_reset(true);
    world.note_reset();
    env.run(env.random(1, 6));
    stop_traffic(world);
    env.assert_reset(false);

    // A translation presented during the release is accepted in the first cycle after it
    XlateReq req;
    req.va = scene.pages[round] + 0x18;
    req.access = kLoad;
    CorePort& core = env.core(0, kDtlb);
    const uint64_t answered = core.answered;
    core.rate = 1.0;
    core.push(req);
    const uint64_t first = env.cycle() + kResetRelease;

    // A doorbell set up in the first cycle after the reset, on the command page that the reset
    // cleared: one action at payload base 0 and no target
    model::SdRequest bare;
    bare.actions = {World::addr_action(scene.pages[4], 1)};
    model::write_payload(world.mem, 0, bare.actions);
    for (uint64_t offset = 128; offset < 176; offset += 8) world.mem.write64(offset, 0);
    const int bell_hart = 2 % kNumHarts;
    int bell_index = -1;
    uint64_t bell_setup = 0;
    env.run(kResetRelease - 1);
    env.apb().post(true, cmd_reg(bell_hart, kCmdDoorbell), 1, [&](const ApbResult& result) {
      if (result.error) env.fail("doorbell in the first cycle after reset refused");
      bell_setup = result.cycle - 1 - result.wait_states;
      Shootdown shootdown;
      shootdown.model_id = world.model->note_doorbell(bare);
      shootdown.seq = world.model->sequence(shootdown.model_id);
      shootdown.initiator = bell_hart;
      shootdown.base = 0;
      shootdown.request = bare;
      shootdown.doorbell_cycle = result.cycle;
      world.shootdowns.push_back(shootdown);
      bell_index = static_cast<int>(world.shootdowns.size() - 1);
    });

    // Then a request to local and remote harts; its REQs wait for the HELLO_ACKs
    const RingResult ring = world.ring(1 % kNumHarts, targets_of(world, local, {{1, 0x0003}, {3, 0x0100}}),
                                       {World::addr_action(scene.pages[5], 1)});
    if (bell_index < 0 || world.shootdowns[bell_index].seq != 1 || bell_setup != first) {
      env.fail(format("doorbell after reset set up at %llu (expected %llu) or misnumbered",
                      (unsigned long long)bell_setup, (unsigned long long)first));
    }
    if (!ring.accepted || world.shootdowns[ring.index].seq != 2) {
      env.fail("second request after reset refused or misnumbered");
    }
    world.wait_complete(bell_index, 3000);
    env.run_until([&] { return core.answered > answered && core.inflight() == 0; }, 5000,
                  "first translation after reset");
    if (core.last_record.accept_cycle != first || core.last_record.req.va != req.va) {
      env.fail(format("first translation after reset accepted at %llu, expected %llu",
                      (unsigned long long)core.last_record.accept_cycle, (unsigned long long)first));
    }
    world.wait_complete(ring.index, 5000);
    expect_cluster_status(world, world.shootdowns[ring.index], 1, 0x0003, model::ST_DONE);
    expect_cluster_status(world, world.shootdowns[ring.index], 3, 0x0100, model::ST_DONE);
    fabric.wait_handshake();
    world.drain();

    // Later requests in both directions work
    const int later = ring_checked(world, 0, targets_of(world, local, {{2, 0x0001}}),
                                   {World::addr_action(scene.pages[6], 1)});
    fabric.issue(2, local, {World::addr_action(scene.pages[7], 1)}, 0);
    world.wait_complete(later, 5000);
    fabric.wait_quiet(20000);
    for (int cluster = 1; cluster < kClusters; ++cluster) {
      if (fabric.peer(cluster).dut_hellos != 1) {
        env.fail(format("cluster %d received %d HELLOs after the reset", cluster, fabric.peer(cluster).dut_hellos));
      }
    }
    drain_log(world);
  }
  report_figure("xc_dut_reset_reqs_across_reset", double(fabric.reqs_across_reset), "REQs");
  int resent = 0;
  for (int cluster = 1; cluster < kClusters; ++cluster) {
    for (const PeerRequest& request : fabric.peer(cluster).requests) resent += request.copies > 1;
  }
  report_figure("xc_dut_reset_peer_reqs_sent_again", double(resent), "REQs");
}

// =============================================================================
// A cluster in the middle of the numbering, with peers on both sides
// =============================================================================

TB_TEST(xc_cluster_five) {
  env.dut().cluster_id_i = 5;
  PeerConfig partly_offline;
  partly_offline.online = 0x7FFF;
  Bench bench = make_bench(env, {{0, partly_offline}, {6, silent_peer()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(2500);
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  start_traffic(world, scene, local, 0.3);

  // Every other cluster, the silent one included
  model::TargetMask every = world.own_targets(local);
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (cluster != 5) add_cluster(every, cluster, 0xC003);
  }
  scene.remap(0);
  const int index = ring_checked(world, 0, every, {World::addr_action(scene.pages[0], 1)});

  // Requests from the clusters below and above, on both trackers of each
  for (int cluster : {0, 4, 7}) {
    for (int request = 0; request < 3; ++request) {
      scene.remap(1 + request);
      fabric.issue(cluster, random_harts(env, local), {World::addr_action(scene.pages[1 + request], 1)}, cluster);
    }
  }
  world.wait_complete(index, 6000);
  const Shootdown& shootdown = world.shootdowns[index];
  expect_cluster_status(world, shootdown, 0, 0x8000, model::ST_SKIPPED);
  expect_cluster_status(world, shootdown, 0, 0x4003, model::ST_DONE);
  expect_cluster_status(world, shootdown, 7, 0xC003, model::ST_DONE);
  expect_cluster_status(world, shootdown, 6, 0xC003, model::ST_TIMEOUT);
  fabric.wait_quiet(10000);
  stop_traffic(world);
  world.drain();
  scene.warm(local);
  for (int cluster : {0, 4, 7}) {
    for (const PeerRequest& request : fabric.peer(cluster).requests) {
      if (!request.acked) env.fail(format("request %u of cluster %d not acknowledged", unsigned(request.seq), cluster));
    }
  }
  const std::vector<uint64_t> entries = drain_log(world);
  expect_timeout_entry(world, entries, shootdown, 1u << 6);
}

// =============================================================================
// Random mix of peer behaviours and requests in both directions
// =============================================================================

TB_TEST(xc_random) {
  std::vector<std::pair<int, PeerConfig>> peers;
  const int silent = static_cast<int>(env.random(1, kClusters - 1));
  std::vector<int> resetting;
  for (int cluster = 1; cluster < kClusters; ++cluster) {
    PeerConfig cfg;
    switch (cluster == silent ? 0 : env.random(1, 4)) {
      case 0:
        cfg = silent_peer();
        break;
      case 1:
        cfg.online = static_cast<uint32_t>(env.random(0, 0xFFFF)) | 0x0001;
        break;
      case 2:
        cfg = slow_peer(200, 2500);
        break;
      case 3:
        cfg.kind = PeerKind::Faulty;
        cfg.doubled_rate = cfg.wrong_seq_rate = cfg.unmatched_rate = 0.15;
        break;
      default:
        cfg = slow_peer(20, 300);
        cfg.kind = PeerKind::Resetting;
        resetting.push_back(cluster);
    }
    peers.push_back({cluster, cfg});
  }
  Bench bench = make_bench(env, peers);
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(4000);
  fabric.credit_delay_max = 20;
  fabric.latency_max = 30;
  fabric.rx_gap = 0.2;
  Scene scene(world, 16);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  LateAcks late(world, fabric);
  start_traffic(world, scene, local, 0.3);

  for (int step = 0; step < 40; ++step) {
    const int page = static_cast<int>(env.random(0, scene.pages.size() - 1));
    scene.remap(page);
    const std::vector<Action> actions{World::addr_action(scene.pages[page], 1)};
    if (env.chance(0.6) && world.outstanding_shootdowns() < 24) {
      model::TargetMask mask = world.own_targets(env.chance(0.8) ? random_harts(env, local) : 0);
      for (int cluster = 1; cluster < kClusters; ++cluster) {
        if (env.chance(0.35)) add_cluster(mask, cluster, random_harts(env, 0xFFFF));
      }
      ring_checked(world, static_cast<int>(env.random(0, kNumHarts - 1)), mask, actions);
    }
    const int cluster = static_cast<int>(env.random(1, kClusters - 1));
    if (cluster != silent && fabric.peer(cluster).outstanding() < 4) {
      fabric.issue(cluster, random_harts(env, local), actions, static_cast<int>(env.random(0, kClusterHarts - 1)));
    }
    if (!resetting.empty() && env.chance(0.08)) {
      const int index = resetting[env.random(0, resetting.size() - 1)];
      if (fabric.peer(index).ready()) fabric.reset_peer(index);
    }
    env.run(env.random(20, 400));

    // One reset of the block itself in odd seeds
    if (step == 20 && (env.options.seed & 1)) {
      env.assert_reset(true);
      world.note_reset();
      env.run(env.random(1, 6));
      env.assert_reset(false);
      env.run(kResetRelease);
      fabric.set_timeout(4000);
      late.start();
    }
    if (step % 8 == 7) {
      for (uint64_t entry : drain_log(world, true)) {
        const int kind = int(entry >> 60);
        if (kind != kLogTimeout && kind != kLogBadAck) {
          env.fail(format("unexpected error log entry 0x%016llx", (unsigned long long)entry));
        }
      }
    }
  }
  world.wait_all_complete(20000);
  fabric.wait_quiet(20000);
  stop_traffic(world);
  world.drain();
  scene.warm(local);
  report_figure("xc_random_acks_dropped", double(late.check("at the end")), "ACKs");
  report_figure("xc_random_requests", double(world.shootdowns.size()), "requests");
  report_figure("xc_random_dut_reqs", double(fabric.dut_reqs), "REQs");
  report_figure("xc_random_dut_acks", double(fabric.dut_acks), "ACKs");
  int ignored = 0;
  int waited = 0;
  int twice = 0;
  for (int cluster = 1; cluster < kClusters; ++cluster) {
    ignored += fabric.peer(cluster).acks_ignored;
    waited += fabric.peer(cluster).reqs_waited;
    twice += fabric.peer(cluster).reqs_applied_twice;
  }
  report_figure("xc_random_acks_ignored_by_peers", double(ignored), "ACKs");
  report_figure("xc_random_empty_cycles_with_credit", double(fabric.flit_gaps), "cycles");
  report_figure("xc_random_reqs_waiting_for_a_context", double(waited), "REQs");
  report_figure("xc_random_reqs_applied_twice", double(twice), "REQs");
  report_figure("xc_random_ack_flits_inside_reqs", double(fabric.acks_inside_reqs), "flits");
  report_figure("xc_random_ack_flits_into_reqs", double(fabric.acks_into_reqs), "flits");
}

// =============================================================================
// REQ flits at one per cycle while credits last
// =============================================================================

TB_TEST(xc_link_rate) {
  Bench bench = make_bench(env, {});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.credit_delay_min = fabric.credit_delay_max = 1;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);

  std::vector<Action> actions;
  for (uint64_t page : scene.pages) actions.push_back(World::addr_action(page, 1));
  const int index = ring_checked(world, 0, targets_of(world, local, {{1, 0xFFFF}}), actions);
  world.wait_complete(index, 3000);
  report_figure("xc_req_8_actions_head_to_tail", double(fabric.last_message_cycles), "cycles");
  report_figure("xc_req_empty_cycles_with_credit", double(fabric.flit_gaps), "cycles");
  if (fabric.flit_gaps != 0) {
    env.fail(format("%llu empty cycles inside REQs with a credit free; 17 flits took %llu cycles",
                    (unsigned long long)fabric.flit_gaps, (unsigned long long)fabric.last_message_cycles));
  }
}

// =============================================================================
// Protocol model counterexamples
// =============================================================================

// A REQ that reaches a peer after its reset and before its HELLO reaches the block. The
// request must complete with the peer's targets done, after the peer has applied it, and
// no later REQ may find the peer's context still in use.
TB_TEST(xc_cx_req_after_reset) {
  PeerConfig peer_cfg = slow_peer(1000, 1000);
  peer_cfg.hello_latency = 300;
  Bench bench = make_bench(env, {{1, peer_cfg}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(20000);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  fabric.reset_peer(1);
  const uint64_t reset_cycle = env.cycle();
  scene.remap(0);
  const int first = ring_checked(world, 0, targets_of(world, local, {{1, 0x000F}}),
                                 {World::addr_action(scene.pages[0], 1)});
  env.run_until([&] { return peer.busy_contexts() > 0; }, 2000, "the REQ at the reset peer");
  env.run_until([&] { return fabric.hellos_to_dut_from(1, reset_cycle) > 0; }, 2000,
                "the peer's HELLO at the block");
  const int second = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{1, 0x0030}}),
                                  {World::addr_action(scene.pages[1], 1)});
  world.wait_complete(first, 10000);
  world.wait_complete(second, 10000);

  const XcFabric::RemoteTrack* track = fabric.track(first, 1);
  expect_cluster_status(world, world.shootdowns[first], 1, 0x000F, model::ST_DONE);
  if (!track || track->ack_delivered <= reset_cycle) {
    env.fail("the request completed without an ACK from after the reset");
  }
  expect_cluster_status(world, world.shootdowns[second], 1, 0x0030, model::ST_DONE);
}

// A peer's ACK from before its reset, overtaken by its HELLO. The ACK is taken before the
// HELLO, and no REQ reaches the peer on a tracker whose context holds a request sent again.
TB_TEST(xc_cx_ack_overtaken) {
  PeerConfig peer_cfg;
  peer_cfg.ack_delay_min = peer_cfg.ack_delay_max = 20;
  peer_cfg.ack_latency = 400;
  Bench bench = make_bench(env, {{1, peer_cfg}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(20000);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  scene.remap(0);
  const int first = ring_checked(world, 0, targets_of(world, local, {{1, 0x0003}}),
                                 {World::addr_action(scene.pages[0], 1)});
  env.run_until([&] { return peer.acks_sent > 0; }, 2000, "the peer's ACK");
  fabric.reset_peer(1);
  PeerConfig after = peer_cfg;
  after.ack_delay_min = after.ack_delay_max = 1500;
  after.ack_latency = 0;
  fabric.configure(1, after);
  env.run_until([&] { return peer.ready(); }, 3000, "HELLO_ACK to the reset peer");

  // Two more requests once the old ACK is in, while the peer still holds the copy sent again
  const XcFabric::RemoteTrack* old_ack = nullptr;
  env.run_until([&] { return (old_ack = fabric.track(first, 1)) && old_ack->ack_delivered != 0; }, 3000,
                "the ACK from before the reset");
  const int second = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{1, 0x0300}}),
                                  {World::addr_action(scene.pages[1], 1)});
  const int third = ring_checked(world, 2 % kNumHarts, targets_of(world, 0, {{1, 0x3000}}),
                                 {World::addr_action(scene.pages[2], 1)});
  world.wait_all_complete(10000);

  expect_cluster_status(world, world.shootdowns[first], 1, 0x0003, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[second], 1, 0x0300, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[third], 1, 0x3000, model::ST_DONE);
}

// =============================================================================
// Malformed messages toward the block are dropped without effect
// =============================================================================

namespace {

std::vector<uint8_t> framed(size_t flits) {
  std::vector<uint8_t> marks(flits, 0);
  marks.front() |= 1;
  marks.back() |= 2;
  return marks;
}

std::vector<uint64_t> req_flits(int src, int dst, int count, uint16_t seq, int tracker) {
  XcMessage message;
  message.type = kXcReq;
  message.src = src;
  message.dst = dst;
  message.tracker = tracker;
  message.seq = seq;
  message.harts = 1;
  message.actions.assign(std::max(count, 1), World::addr_action(0x4000'0000, 1));
  std::vector<uint64_t> flits = message.flits();
  flits[0] = (flits[0] & ~(uint64_t(0xF) << 27)) | uint64_t(count & 0xF) << 27;
  if (count == 0) flits.resize(1);
  return flits;
}

}  // namespace

TB_TEST(xc_rx_malformed) {
  PeerConfig steady;
  steady.ack_delay_min = 20;
  steady.ack_delay_max = 60;
  Bench bench = make_bench(env, {{3, steady}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  const int own = fabric.cluster;
  XcPeer& peer = fabric.peer(3);

  XcMessage ack;
  ack.type = kXcAck;
  ack.src = 3;
  ack.dst = own;
  ack.seq = 0x7001;
  XcMessage hello;
  hello.type = kXcHello;
  hello.src = 3;
  hello.dst = own;

  // Each is followed by a request in both directions, which must work
  std::vector<std::pair<int, std::pair<std::vector<uint64_t>, std::vector<uint8_t>>>> cases;
  auto add = [&](int vc, std::vector<uint64_t> flits, std::vector<uint8_t> marks) {
    cases.push_back({vc, {std::move(flits), std::move(marks)}});
  };
  add(kVcReq, req_flits(3, 4, 1, 0x7000, 0), framed(3));                   // other destination
  add(kVcReq, req_flits(own, own, 1, 0x7000, 0), framed(3));               // own cluster as source
  add(kVcReq, {uint64_t(7) | 3 << 4 | uint64_t(own) << 7}, {3});           // unknown type
  add(kVcReq, ack.flits(), {3});                                           // ACK on the REQ VC
  add(kVcReq, hello.flits(), {1});                                         // no tail
  {
    std::vector<uint64_t> early = req_flits(3, own, 1, 0x7000, 0);
    early.pop_back();
    add(kVcReq, early, framed(2));                                         // tail early
  }
  {
    std::vector<uint64_t> late = req_flits(3, own, 1, 0x7000, 1);
    late.push_back(late.back());
    add(kVcReq, late, framed(4));                                          // tail late
  }
  add(kVcReq, req_flits(3, own, 0, 0x7000, 0), framed(1));                 // no action
  add(kVcReq, req_flits(3, own, 9, 0x7000, 1), framed(19));                // nine actions

  for (size_t index = 0; index < cases.size(); ++index) {
    fabric.inject_raw(3, cases[index].first, cases[index].second.first, cases[index].second.second);
    scene.remap(index % 4);
    const int ring = ring_checked(world, int(index) % kNumHarts, targets_of(world, local, {{3, 0x0011}}),
                                  {World::addr_action(scene.pages[index % 4], 1)});
    fabric.issue(3, random_harts(env, local), {World::addr_action(scene.pages[(index + 1) % 4], 1)}, 1);
    world.wait_complete(ring, 3000);
    fabric.wait_quiet(3000);
  }

  // A second REQ on a tracker whose context is in use, right behind the first, is not malformed:
  // it waits for the context and is answered after the first
  fabric.issue(3, local, {World::addr_action(scene.pages[0], 1)}, 2);
  env.run_until([&] { return peer.tracker_request[0] >= 0; }, 1000, "the peer's REQ");
  const PeerRequest& held = peer.requests[peer.tracker_request[0]];
  const uint16_t behind = static_cast<uint16_t>(held.seq + 0x1000);
  peer.extra_acks.push_back({0, behind});
  fabric.inject_raw(3, kVcReq, req_flits(3, own, 1, behind, 0), framed(3));
  env.run_until([&] { return peer.extra_acks.empty(); }, 3000, "the ACK of the REQ behind a context in use");
  fabric.wait_quiet(3000);
  world.drain();
  scene.warm(local);

  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) {
    env.fail(format("error log holds %zu entries after malformed messages, the first 0x%016llx", entries.size(),
                    (unsigned long long)entries.front()));
  }
}

// =============================================================================
// A peer's HELLO frees the tracker of a timed-out request
// =============================================================================

TB_TEST(xc_timeout_then_hello) {
  Bench bench = make_bench(env, {{2, slow_peer(6000, 6000)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(1500);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  const std::vector<Action> actions{World::addr_action(scene.pages[0], 1)};

  // Both trackers held by timed-out requests
  const int first = ring_checked(world, 0, targets_of(world, local, {{2, 0x0001}}), actions);
  const int second = ring_checked(world, 1 % kNumHarts, targets_of(world, local, {{2, 0x0002}}), actions);
  world.wait_complete(first, 4000);
  world.wait_complete(second, 4000);
  expect_cluster_status(world, world.shootdowns[first], 2, 0x0001, model::ST_TIMEOUT);
  expect_cluster_status(world, world.shootdowns[second], 2, 0x0002, model::ST_TIMEOUT);
  std::vector<uint64_t> entries = drain_log(world);
  if (count_kind(entries, kLogTimeout) != 2) env.fail("expected two timeout entries");

  // The peer resets and loses both; its HELLO frees the trackers, and nothing is sent again
  fabric.reset_peer(2);
  fabric.configure(2, PeerConfig());
  env.run_until([&] { return fabric.peer(2).ready(); }, 3000, "HELLO_ACK to the reset peer");
  const int third = ring_checked(world, 2 % kNumHarts, targets_of(world, 0, {{2, 0x0010}}), actions);
  const int fourth = ring_checked(world, 3 % kNumHarts, targets_of(world, 0, {{2, 0x0020}}), actions);
  world.wait_complete(third, 1000);
  world.wait_complete(fourth, 1000);
  expect_cluster_status(world, world.shootdowns[third], 2, 0x0010, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[fourth], 2, 0x0020, model::ST_DONE);
  if (fabric.resent_reqs != 0) env.fail("a timed-out request was sent again after the HELLO");
  entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}

// =============================================================================
// A timeout cancels the REQs still waiting for a tracker
// =============================================================================

TB_TEST(xc_timeout_cancels) {
  Bench bench = make_bench(env, {{4, slow_peer(4000, 4000)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(1500);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  const std::vector<Action> actions{World::addr_action(scene.pages[0], 1)};

  // Two REQs held by the peer, two waiting for its trackers; all four time out
  std::vector<int> indices;
  for (int request = 0; request < 4; ++request) {
    const model::TargetMask mask = targets_of(world, local, {{4, 1u << request}});
    indices.push_back(ring_checked(world, request % kNumHarts, mask, actions));
  }
  for (int index : indices) world.wait_complete(index, 4000);
  for (int request = 0; request < 4; ++request) {
    expect_cluster_status(world, world.shootdowns[indices[request]], 4, 1u << request, model::ST_TIMEOUT);
  }
  std::vector<uint64_t> entries = drain_log(world);
  if (count_kind(entries, kLogTimeout) != 4) env.fail("expected four timeout entries");

  // The late ACKs free the trackers and are logged; the waiting REQs are never sent
  fabric.configure(4, PeerConfig());
  fabric.wait_quiet(8000);
  if (fabric.peer(4).reqs_taken != 2) env.fail(format("cluster 4 took %d REQs, expected 2", fabric.peer(4).reqs_taken));
  entries = drain_log(world);
  if (count_kind(entries, kLogBadAck) != 2 || entries.size() != 2) env.fail("expected two late-ACK entries");
  for (uint64_t entry : entries) expect_bad_ack_entry(world, entry, 1u << 4, 1u << 3);
  const int after = ring_checked(world, 0, targets_of(world, local, {{4, 0x00F0}}), actions);
  world.wait_complete(after, 2000);
  expect_cluster_status(world, world.shootdowns[after], 4, 0x00F0, model::ST_DONE);
}

// A peer's ACK from before its reset, overtaken by its HELLO, reaches the block before the
// request is sent again: the block's transmit credits are held back meanwhile. The request
// completes once, done from that ACK; a copy sent again is answered, dropped and logged.
TB_TEST(xc_cx_ack_before_resend) {
  PeerConfig peer_cfg;
  peer_cfg.ack_delay_min = peer_cfg.ack_delay_max = 20;
  peer_cfg.ack_latency = 300;
  Bench bench = make_bench(env, {{1, peer_cfg}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(20000);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  scene.remap(0);
  const int first = ring_checked(world, 0, targets_of(world, local, {{1, 0x0003}}),
                                 {World::addr_action(scene.pages[0], 1)});
  env.run_until([&] { return peer.acks_sent > 0; }, 2000, "the peer's ACK");

  // Use up the REQ credits with a long REQ to another peer, then reset the peer
  fabric.credit_hold_until[kVcReq] = env.cycle() + 1000;
  const int second = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{2, 0x0001}}),
                                  std::vector<Action>(8, World::addr_action(scene.pages[1], 1)));
  const int third = ring_checked(world, 2 % kNumHarts, targets_of(world, 0, {{3, 0x0001}}),
                                 {World::addr_action(scene.pages[1], 1)});
  fabric.reset_peer(1);
  PeerConfig after = peer_cfg;
  after.ack_latency = 0;
  fabric.configure(1, after);
  world.wait_complete(first, 3000);
  world.wait_complete(second, 5000);
  world.wait_complete(third, 5000);
  fabric.wait_quiet(5000);

  expect_cluster_status(world, world.shootdowns[first], 1, 0x0003, model::ST_DONE);
  const XcFabric::RemoteTrack* track = fabric.track(first, 1);
  if (!track || track->ack_delivered == 0) env.fail("the request completed without the peer's ACK");
  const std::vector<uint64_t> entries = drain_log(world);
  if (count_kind(entries, kLogBadAck) != fabric.resent_reqs || int(entries.size()) != fabric.resent_reqs) {
    env.fail(format("error log holds %zu entries, expected one late ACK for each of the %d REQs sent again",
                    entries.size(), fabric.resent_reqs));
  }
  report_figure("xc_cx_ack_before_resend_resent", double(fabric.resent_reqs), "REQs");
}

// =============================================================================
// A peer and the block reset together
// =============================================================================

// The peer's HELLO is sent while the block is in reset and dropped; the block's HELLO then
// finds the peer waiting for its own HELLO_ACK, and the peer says HELLO again.
TB_TEST(xc_both_reset) {
  PeerConfig peer_cfg = slow_peer(50, 300);
  Bench bench = make_bench(env, {{2, peer_cfg}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(2);

  for (int request = 0; request < 3; ++request) {
    ring_checked(world, request % kNumHarts, targets_of(world, local, {{2, 0x0003}}),
                 {World::addr_action(scene.pages[request], 1)});
    fabric.issue(2, local, {World::addr_action(scene.pages[3], 1)}, 1);
  }
  env.run(env.random(100, 300));

  env.assert_reset(true);
  world.note_reset();
  env.run(2);
  fabric.reset_peer(2);
  env.run(env.random(20, 40));
  env.assert_reset(false);
  env.run(kResetRelease);
  fabric.wait_handshake();

  // Both directions work again
  const int after = ring_checked(world, 0, targets_of(world, local, {{2, 0x0300}}),
                                 {World::addr_action(scene.pages[0], 1)});
  const int index = fabric.issue(2, local, {World::addr_action(scene.pages[1], 1)}, 3);
  world.wait_complete(after, 5000);
  expect_cluster_status(world, world.shootdowns[after], 2, 0x0300, model::ST_DONE);
  fabric.wait_quiet(10000);
  if (!peer.requests[index].acked) env.fail("the peer's request after the resets was not acknowledged");
  report_figure("xc_both_reset_hellos_to_peer", double(peer.dut_hellos), "HELLOs");
  drain_log(world);
}

// =============================================================================
// Peer resets under traffic with the timer off
// =============================================================================

// With SD_TIMEOUT at 0 nothing completes by timeout, so a request that a reset loses hangs.
// The peer resets several times, twice in a row before its HELLO_ACK in some rounds.
TB_TEST(xc_cx_reset_no_timer) {
  PeerConfig peer_cfg = slow_peer(20, 300);
  peer_cfg.kind = PeerKind::Resetting;
  Bench bench = make_bench(env, {{2, peer_cfg}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(0);
  fabric.latency_max = 40;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  LateAcks late(world, fabric);
  start_traffic(world, scene, local, 0.3);
  XcPeer& peer = fabric.peer(2);

  for (int round = 0; round < 6; ++round) {
    for (int request = 0; request < 3; ++request) {
      const int page = static_cast<int>(env.random(0, scene.pages.size() - 1));
      const model::TargetMask mask = targets_of(world, random_harts(env, local), {{2, random_harts(env, 0xFFFF)}});
      ring_checked(world, request % kNumHarts, mask, {World::addr_action(scene.pages[page], 1)});
    }
    fabric.issue(2, random_harts(env, local), {World::addr_action(scene.pages[round], 1)}, 1);
    fabric.issue(2, random_harts(env, local), {World::addr_action(scene.pages[round + 1], 1)}, 2);
    env.run(env.random(30, 300));
    fabric.reset_peer(2);
    if (round % 2 == 1) {
      env.run(env.random(5, 30));
      fabric.reset_peer(2);
    }
    env.run_until([&] { return peer.ready(); }, 5000, "HELLO_ACK to the reset peer");
  }
  world.wait_all_complete(20000);
  fabric.wait_quiet(20000);
  stop_traffic(world);
  world.drain();
  late.check("at the end");
  const std::vector<uint64_t> entries = drain_log(world, true);
  if (count_kind(entries, kLogTimeout) != 0) env.fail("a request timed out with the timer off");
}


// =============================================================================
// Reset cases of the revised rules
// =============================================================================

// A REQ taken by a peer after its reset and before the block has handled its HELLO is sent
// again; the copy waits for the context that the first one holds, is applied a second time,
// and its ACK is dropped and logged. Even seeds carry eight actions, so that the waiting copy
// also holds the block inside its message.
TB_TEST(xc_cx_req_taken_twice) {
  PeerConfig peer_cfg = slow_peer(600, 600);
  peer_cfg.hello_latency = 200;
  Bench bench = make_bench(env, {{1, peer_cfg}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(20000);
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);
  LateAcks late(world, fabric);
  const int count = env.options.seed % 2 == 0 ? 8 : 1;

  fabric.reset_peer(1);
  scene.remap(0);
  const int first = ring_checked(world, 0, targets_of(world, local, {{1, 0x000F}}), actions_of(scene, 0, count));
  env.run_until([&] { return peer.busy_contexts() > 0; }, 2000, "the REQ at the reset peer");
  if (fabric.hellos_to_dut_from(1, peer.reset_cycle) != 0) env.fail("the peer's HELLO came before the REQ");

  // A request to another peer behind the copy, and one from that peer to the block
  const int other = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{2, 0x0003}}), actions_of(scene, 2, 1));
  fabric.issue(2, local, actions_of(scene, 3, 1), 0);
  world.wait_complete(first, 10000);
  world.wait_complete(other, 10000);
  expect_cluster_status(world, world.shootdowns[first], 1, 0x000F, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[other], 2, 0x0003, model::ST_DONE);
  fabric.wait_quiet(10000);
  if (fabric.resent_reqs != 1 || peer.reqs_waited != 1 || peer.reqs_applied_twice != 1) {
    env.fail(format("%d REQs sent again, %d waited, %d applied twice; expected one each", fabric.resent_reqs,
                    peer.reqs_waited, peer.reqs_applied_twice));
  }
  if (late.check("after the copy") != 1) env.fail("the copy's ACK was not the one late ACK");

  // Both trackers serve the peer again
  const int third = ring_checked(world, 0, targets_of(world, 0, {{1, 0x0010}}), actions_of(scene, 4, 1));
  const int fourth = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{1, 0x0020}}), actions_of(scene, 5, 1));
  world.wait_complete(third, 3000);
  world.wait_complete(fourth, 3000);
  expect_cluster_status(world, world.shootdowns[fourth], 1, 0x0020, model::ST_DONE);
  late.check("at the end");
}

// The REQ of a request that timed out at the block reaches a peer after its reset and holds
// the context that the peer's HELLO freed at the block. The next REQ on that tracker waits for
// the context and completes done once the old request's ACK has gone.
TB_TEST(xc_cx_timeout_reset) {
  PeerConfig peer_cfg = slow_peer(3000, 3000);
  peer_cfg.hello_latency = 1500;
  Bench bench = make_bench(env, {{1, peer_cfg}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(1000);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);
  const std::vector<Action> actions{World::addr_action(scene.pages[0], 1)};

  fabric.reset_peer(1);
  const int first = ring_checked(world, 0, targets_of(world, local, {{1, 0x0001}}), actions);
  world.wait_complete(first, 3000);
  expect_cluster_status(world, world.shootdowns[first], 1, 0x0001, model::ST_TIMEOUT);
  if (peer.busy_contexts() != 1) env.fail("the reset peer does not hold the timed-out request");
  std::vector<uint64_t> entries = drain_log(world);
  expect_timeout_entry(world, entries, world.shootdowns[first], 1u << 1);
  env.run_until([&] { return peer.ready(); }, 3000, "HELLO_ACK to the reset peer");

  // Both trackers taken: one REQ lands on the context of the timed-out request and waits
  fabric.set_timeout(20000);
  PeerConfig answering = slow_peer(300, 300);
  fabric.configure(1, answering);
  const int second = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{1, 0x0002}}), actions);
  const int third = ring_checked(world, 2 % kNumHarts, targets_of(world, 0, {{1, 0x0004}}), actions);
  world.wait_complete(second, 6000);
  world.wait_complete(third, 6000);
  expect_cluster_status(world, world.shootdowns[second], 1, 0x0002, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[third], 1, 0x0004, model::ST_DONE);
  if (peer.reqs_waited != 1) env.fail(format("%d REQs waited for a context, expected 1", peer.reqs_waited));
  fabric.wait_quiet(10000);
  env.run(50);
  entries = drain_log(world);
  if (count_kind(entries, kLogBadAck) != 1 || entries.size() != 1) {
    env.fail(format("error log holds %zu entries, %d of them late ACKs, expected the timed-out request's ACK only",
                    entries.size(), count_kind(entries, kLogBadAck)));
  }
  expect_bad_ack_entry(world, entries[0], 1u << 1, (1u << 1) | (1u << 2) | (1u << 3));

  // Two at a time again
  const int fourth = ring_checked(world, 0, targets_of(world, 0, {{1, 0x0010}}), actions);
  const int fifth = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{1, 0x0020}}), actions);
  int most = 0;
  env.run_until([&] {
    most = std::max(most, peer.busy_contexts());
    return world.shootdowns[fourth].completed && world.shootdowns[fifth].completed;
  }, 5000, "two requests to the peer");
  expect_cluster_status(world, world.shootdowns[fourth], 1, 0x0010, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[fifth], 1, 0x0020, model::ST_DONE);
  if (most != kTrackers) env.fail(format("the peer held at most %d REQs at a time, expected %d", most, kTrackers));
}

// A peer resets again before the block has handled its HELLO: twice in the first round and
// three times in the second, holding REQs of the block and with its own requests in flight.
// Every request completes done, from an ACK of the peer's last life.
TB_TEST(xc_cx_peer_reset_again) {
  PeerConfig peer_cfg = slow_peer(150, 400);
  peer_cfg.hello_latency = 250;
  Bench bench = make_bench(env, {{1, peer_cfg}, {3, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(0);
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);
  LateAcks late(world, fabric);

  for (int round = 0; round < 2; ++round) {
    std::vector<int> indices;
    for (int request = 0; request < 3; ++request) {
      scene.remap(request);
      indices.push_back(ring_checked(world, request % kNumHarts,
                                     targets_of(world, local, {{1, 0x0F0F}, {3, 0x0001}}),
                                     actions_of(scene, request, request == 1 ? 8 : 1)));
    }
    fabric.issue(1, local, actions_of(scene, 4, 1), 1);
    fabric.issue(1, local, actions_of(scene, 5, 2), 2);
    env.run_until([&] { return peer.busy_contexts() == kTrackers; }, 3000, "two REQs held by the peer");
    const int resets = round == 0 ? 2 : 3;
    fabric.reset_peer(1);
    const uint64_t first_reset = peer.reset_cycle;
    for (int reset = 1; reset < resets; ++reset) {
      env.run(env.random(20, 100));
      if (fabric.hellos_to_dut_from(1, first_reset) != 0) env.fail("the block took a HELLO before the next reset");
      fabric.reset_peer(1);
    }
    world.wait_all_complete(20000);
    for (int index : indices) {
      expect_cluster_status(world, world.shootdowns[index], 1, 0x0F0F, model::ST_DONE);
      expect_cluster_status(world, world.shootdowns[index], 3, 0x0001, model::ST_DONE);
    }
    env.run_until([&] { return peer.ready(); }, 5000, "HELLO_ACK of the peer's last generation");
    fabric.issue(1, local, actions_of(scene, 6, 1), 3);
    fabric.wait_quiet(20000);
    late.check(round == 0 ? "after two resets" : "after three resets");
  }
  report_figure("xc_cx_peer_reset_again_resent", double(fabric.resent_reqs), "REQs");
  report_figure("xc_cx_peer_reset_again_applied_twice", double(peer.reqs_applied_twice), "REQs");
  report_figure("xc_cx_peer_reset_again_stale_hello_acks", double(peer.stale_answers), "HELLO_ACKs");
  if (fabric.resent_reqs == 0) env.fail("no REQ was sent again");
}

// A peer's 8-action REQ sent while the block is in reset arrives after it, and the peer sends
// it again on the block's HELLO. The copy reaches the block right behind the first and waits
// for its context, with a REQ of another peer behind it. The block answers both copies and the
// other peer's request.
TB_TEST(xc_cx_copy_at_block) {
  PeerConfig peer_cfg;
  peer_cfg.req_latency = 300;
  PeerConfig later = peer_cfg;
  later.req_latency = 320;
  Bench bench = make_bench(env, {{1, peer_cfg}, {2, later}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);
  const int ignored = peer.acks_ignored;

  env.assert_reset(true);
  world.note_reset();
  const int copied = fabric.issue(1, local, actions_of(scene, 0, 8), 3);
  env.run(4);
  env.assert_reset(false);
  env.run(kResetRelease);
  env.run_until([&] { return peer.requests[copied].copies == 2 && fabric.peer(2).answered == fabric.dut_generation(); },
                1000, "the copy after the block's HELLO");
  const int behind = fabric.issue(2, local, actions_of(scene, 2, 1), 4);
  fabric.wait_handshake();
  env.run_until([&] { return peer.requests[copied].acked != 0 && fabric.peer(2).requests[behind].acked != 0; }, 3000,
                "the ACKs of both requests");
  env.run_until([&] { return peer.acks_ignored > ignored; }, 3000, "the ACK of the copy");
  fabric.wait_quiet(5000);
  if (peer.acks_ignored != ignored + 1) {
    env.fail(format("the peer took %d second ACKs, expected one for the copy", peer.acks_ignored - ignored));
  }
  world.drain();
  scene.warm(local);
  drain_log(world);
}

// =============================================================================
// Review cases of the revised rules
// =============================================================================

// The block resets three times. The peer answers slowly, and the peer itself resets with the
// block the first time, so that the block says HELLO twice in one life and a HELLO_ACK of
// an earlier life is in flight across each later reset. No REQ may leave before the HELLO_ACK
// of the current generation, and no ACK of an earlier life may complete a request.
TB_TEST(xc_stale_hello_ack) {
  PeerConfig peer_cfg = slow_peer(100, 300);
  peer_cfg.hello_ack_latency = 400;
  peer_cfg.undispatched = 1.0;
  Bench bench = make_bench(env, {{1, peer_cfg}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  // First life: a request held by the peer
  ring_checked(world, 0, targets_of(world, local, {{1, 0x0003}}), actions_of(scene, 0, 1));
  env.run_until([&] { return peer.busy_contexts() > 0; }, 2000, "the REQ at the peer");

  // The block and the peer reset together. The peer's first HELLO is dropped and it resets
  // once more, so that its next HELLO reaches the block while the block waits for its answer.
  env.assert_reset(true);
  world.note_reset();
  env.run(3);
  fabric.reset_peer(1);
  env.run(3);
  env.assert_reset(false);
  env.run(kResetRelease);
  env.run(40);
  fabric.reset_peer(1);
  ring_checked(world, 1 % kNumHarts, targets_of(world, local, {{1, 0x0030}}), actions_of(scene, 1, 1));
  env.run_until([&] { return fabric.answer_taken(1); }, 3000, "HELLO_ACK of the second life");
  env.run_until([&] { return peer.busy_contexts() > 0; }, 2000, "the second life's REQ at the peer");
  if (peer.dut_hellos < 2) {
    env.fail(format("the block said HELLO %d times in its second life, expected 2", peer.dut_hellos));
  }

  // Second reset right after the REQ left; the third before the HELLO_ACK of the third life
  reset_block(world, 4);
  ring_checked(world, 0, targets_of(world, local, {{1, 0x0300}}), actions_of(scene, 2, 1));
  env.run(60);
  if (fabric.answer_taken(1)) env.fail("the HELLO_ACK of the third life came too early for the case");
  reset_block(world, 4);
  const int last = ring_checked(world, 2 % kNumHarts, targets_of(world, local, {{1, 0x3000}}), actions_of(scene, 3, 1));
  world.wait_complete(last, 6000);
  expect_cluster_status(world, world.shootdowns[last], 1, 0x3000, model::ST_DONE);
  const XcFabric::RemoteTrack* track = fabric.track(last, 1);
  if (!track || track->ack_delivered == 0) env.fail("the last request completed without its own ACK");

  // HELLO_ACKs of earlier lives reached the block and were ignored
  fabric.wait_quiet(10000);
  report_figure("xc_stale_hello_acks_at_peer", double(peer.stale_answers), "HELLO_ACKs");
  report_figure("xc_stale_hello_acks_at_block", double(fabric.stale_answers_to_dut), "HELLO_ACKs");
  if (fabric.stale_answers_to_dut == 0) env.fail("no HELLO_ACK of an earlier life reached the block");
}

// A peer resets and loses both of the block's REQs. The block handles its HELLO and queues the
// copies, but the link has no REQ credit: the block is inside a long REQ to another peer. Both
// requests time out before the copies can leave, which frees their trackers at once, and both
// trackers then serve the peer.
TB_TEST(xc_resend_timeout) {
  Bench bench = make_bench(env, {{1, slow_peer(5000, 5000)}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(1500);
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  const int first = ring_checked(world, 0, targets_of(world, local, {{1, 0x0001}}), actions_of(scene, 0, 1));
  const int second = ring_checked(world, 1 % kNumHarts, targets_of(world, local, {{1, 0x0002}}), actions_of(scene, 1, 1));
  env.run_until([&] { return peer.busy_contexts() == kTrackers; }, 2000, "both REQs at the peer");

  // The block uses up its REQ credits inside an 8-action REQ; then the peer resets
  fabric.credit_hold_until[kVcReq] = ~uint64_t(0);
  const int blocker = ring_checked(world, 2 % kNumHarts, targets_of(world, 0, {{2, 0x0001}}), actions_of(scene, 0, 8));
  env.run_until([&] { return fabric.dut_inside(kVcReq) && fabric.dut_credits(kVcReq) == 0; }, 1000,
                "the block inside a REQ without credits");
  fabric.reset_peer(1);
  world.wait_complete(first, 4000);
  world.wait_complete(second, 4000);
  expect_cluster_status(world, world.shootdowns[first], 1, 0x0001, model::ST_TIMEOUT);
  expect_cluster_status(world, world.shootdowns[second], 1, 0x0002, model::ST_TIMEOUT);
  if (fabric.hellos_to_dut_from(1, peer.reset_cycle) == 0) env.fail("the peer's HELLO never reached the block");
  env.run(20);
  fabric.credit_hold_until[kVcReq] = 0;
  world.wait_complete(blocker, 4000);
  env.run_until([&] { return peer.ready(); }, 3000, "HELLO_ACK to the reset peer");
  if (fabric.resent_reqs != 0) env.fail(format("%d copies of timed-out requests were sent", fabric.resent_reqs));

  // Both trackers free
  fabric.configure(1, slow_peer(200, 200));
  const int third = ring_checked(world, 0, targets_of(world, 0, {{1, 0x0010}}), actions_of(scene, 2, 1));
  const int fourth = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{1, 0x0020}}), actions_of(scene, 3, 1));
  int most = 0;
  env.run_until([&] {
    most = std::max(most, peer.busy_contexts());
    return world.shootdowns[third].completed && world.shootdowns[fourth].completed;
  }, 1000, "two requests to the peer on both trackers");
  expect_cluster_status(world, world.shootdowns[third], 1, 0x0010, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[fourth], 1, 0x0020, model::ST_DONE);
  if (most != kTrackers) env.fail(format("the peer held at most %d REQs at a time, expected %d", most, kTrackers));
  drain_log(world);
}

// The block and a peer reset together with 8-action REQs in flight both ways. Then the peer
// resets alone holding an 8-action REQ that it took after its reset, so that the copy waits at
// its REQ channel and the block, stuck inside the copy without REQ credits, must still send the
// ACKs of the 8-action requests that the other peers keep sending it.
TB_TEST(xc_credit_cycle) {
  PeerConfig peer_cfg = slow_peer(50, 200);
  Bench bench = make_bench(env, {{1, peer_cfg}, {2, PeerConfig()}, {3, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.set_timeout(0);
  fabric.rx_gap = 0.2;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  // Together, with traffic in flight
  for (int request = 0; request < 2; ++request) {
    ring_checked(world, request % kNumHarts, targets_of(world, local, {{1, 0x00FF}}), actions_of(scene, request, 8));
    fabric.issue(1, local, actions_of(scene, request + 2, 8), 1);
  }
  env.run(env.random(30, 80));
  fabric.credit_hold_until[kVcReq] = env.cycle() + 200;
  env.assert_reset(true);
  world.note_reset();
  env.run(2);
  fabric.reset_peer(1);
  env.run(4);
  env.assert_reset(false);
  env.run(kResetRelease);
  fabric.wait_handshake(5000);
  fabric.wait_quiet(20000);

  // The peer alone: a REQ taken after its reset, and its copy held at the peer
  PeerConfig holding = slow_peer(2500, 2500);
  holding.hello_latency = 150;
  fabric.configure(1, holding);
  LateAcks late(world, fabric);
  fabric.reset_peer(1);
  const int held = ring_checked(world, 0, targets_of(world, 0, {{1, 0x0101}}), actions_of(scene, 0, 8));
  env.run_until([&] { return peer.blocked; }, 3000, "the copy waiting at the peer");
  const uint64_t blocked_at = env.cycle();
  const int inside_before = fabric.acks_inside_reqs;

  // Requests of the other peers, each acknowledged while the block is still inside the copy
  std::vector<std::pair<int, int>> remote;
  for (int request = 0; request < 6; ++request) {
    const int cluster = 2 + request % 2;
    remote.push_back({cluster, fabric.issue(cluster, local, actions_of(scene, request, 8), request)});
  }
  env.run_until([&] {
    for (const auto& entry : remote) {
      if (!fabric.peer(entry.first).requests[entry.second].acked) return false;
    }
    return true;
  }, 2000, "the ACKs of the other peers' requests while the block waits for REQ credits");
  if (!peer.blocked) env.fail("the copy stopped waiting before the other peers' ACKs were sent");
  report_figure("xc_credit_cycle_ack_flits_inside_reqs", double(fabric.acks_inside_reqs - inside_before),
                "flits");
  if (fabric.acks_inside_reqs == inside_before) env.fail("no ACK flit went between the flits of the block's REQ");
  world.wait_complete(held, 8000);
  expect_cluster_status(world, world.shootdowns[held], 1, 0x0101, model::ST_DONE);
  report_figure("xc_credit_cycle_copy_wait", double(env.cycle() - blocked_at), "cycles");
  late.check("after the copy");
}

// =============================================================================
// Accesses in the first cycle after a reset in mid-traffic
// =============================================================================

namespace {

// A reset of the given kind under traffic in both directions, then a translation and an APB
// read presented so that each is accepted in the first cycle after the reset ends
void reset_then_access(Env& env, bool cold) {
  Bench bench = make_bench(env, {{1, slow_peer(50, 400)}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);

  // Two cluster resets first, so that the cold reset has a generation to clear
  for (int round = 0; round < 2; ++round) {
    reset_block(world, 4);
    fabric.wait_handshake();
  }

  for (int round = 0; round < 2; ++round) {
    start_traffic(world, scene, local, 0.5);
    for (int request = 0; request < 4; ++request) {
      ring_checked(world, request % kNumHarts, targets_of(world, local, {{1, 0x0011}, {2, 0x0F00}}),
                   actions_of(scene, request, request == 0 ? 8 : 1));
      fabric.issue(1 + request % 2, random_harts(env, local), actions_of(scene, request + 4, 1), 2);
    }
    env.run(env.random(40, 300));

    const int generation = fabric.dut_generation();
    if (cold) {
      env.assert_cold_reset(true);
    } else {
      env.assert_reset(true);
    }
    world.note_reset();
    env.run(env.random(1, 6));
    stop_traffic(world);
    if (cold) {
      env.assert_cold_reset(false);
    } else {
      env.assert_reset(false);
    }

    // Both presented during the release
    XlateReq req;
    req.va = scene.pages[round] + 0x28;
    req.access = kLoad;
    CorePort& core = env.core(kNumHarts - 1, kDtlb);
    const uint64_t answered = core.answered;
    core.rate = 1.0;
    core.push(req);
    const uint64_t first = env.cycle() + kResetRelease;
    uint64_t apb_setup = 0;
    uint32_t id = 0;
    env.run(kResetRelease - 1);
    env.apb().post(false, kRegId, 0, [&](const ApbResult& result) {
      if (result.error) env.fail("ID read after reset refused");
      apb_setup = result.cycle - 1 - result.wait_states;
      id = result.data;
    });
    env.run_until([&] { return core.answered > answered && core.inflight() == 0; }, 5000,
                  "first translation after reset");
    if (core.last_record.accept_cycle != first || core.last_record.req.va != req.va) {
      env.fail(format("first translation after reset accepted at %llu, expected %llu",
                      (unsigned long long)core.last_record.accept_cycle, (unsigned long long)first));
    }
    env.apb().flush();
    if (apb_setup != first || id != kIdValue) {
      env.fail(format("APB read after reset set up at %llu (expected %llu), read 0x%08x", (unsigned long long)apb_setup,
                      (unsigned long long)first, id));
    }

    // The generation restarts after the cold reset and steps after the cluster reset
    const int expected = cold ? 1 : (generation + 1) % kGenerations;
    if (fabric.dut_generation() != expected) {
      env.fail(format("link generation %d after the reset, expected %d", fabric.dut_generation(), expected));
    }
    fabric.wait_handshake();
    LateAcks late(world, fabric);
    const int later = ring_checked(world, 0, targets_of(world, local, {{1, 0x0003}, {2, 0x0100}}),
                                   actions_of(scene, 5, 1));
    fabric.issue(1, local, actions_of(scene, 6, 1), 0);
    world.wait_complete(later, 5000);
    expect_cluster_status(world, world.shootdowns[later], 1, 0x0003, model::ST_DONE);
    expect_cluster_status(world, world.shootdowns[later], 2, 0x0100, model::ST_DONE);
    late.check("after the reset");
    world.drain();
    drain_log(world, true);
  }
}

}  // namespace

TB_TEST(xc_cold_reset_access) { reset_then_access(env, true); }

TB_TEST(xc_cluster_reset_access) { reset_then_access(env, false); }

// =============================================================================
// Link generation across many resets
// =============================================================================

// The block and one peer each reset 17 times, every HELLO handled before the next reset, so
// that both generations wrap; then a cold reset restarts the block's at 1. A request in each
// direction must complete after every reset.
TB_TEST(xc_generation_wrap) {
  Bench bench = make_bench(env, {{1, slow_peer(20, 60)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  for (int round = 0; round < 2 * (kGenerations + 1); ++round) {
    if (round % 2 == 0) {
      reset_block(world, 3);
    } else {
      fabric.reset_peer(1);
    }
    fabric.wait_handshake();
    const int index = ring_checked(world, round % kNumHarts, targets_of(world, local, {{1, 0x0101}}),
                                   actions_of(scene, round, 1));
    const int remote = fabric.issue(1, local, actions_of(scene, round + 1, 1), round % kClusterHarts);
    world.wait_complete(index, 3000);
    expect_cluster_status(world, world.shootdowns[index], 1, 0x0101, model::ST_DONE);
    env.run_until([&] { return peer.requests[remote].acked != 0; }, 3000, "the peer's request");
  }
  if (fabric.dut_generation() != (1 + kGenerations + 1) % kGenerations || peer.generation != 2) {
    env.fail(format("generations %d at the block and %d at the peer after 17 resets each", fabric.dut_generation(),
                    peer.generation));
  }

  env.cold_reset(5);
  world.note_reset();
  fabric.wait_handshake();
  if (fabric.dut_generation() != 1 || peer.generation != 1) env.fail("the cold reset did not restart the generations");
  const int last = ring_checked(world, 0, targets_of(world, local, {{1, 0x0003}}), actions_of(scene, 0, 1));
  world.wait_complete(last, 3000);
  expect_cluster_status(world, world.shootdowns[last], 1, 0x0003, model::ST_DONE);
}

// =============================================================================
// Protocol model counterexamples
// =============================================================================

// The block and a peer reset together, and each takes the other's HELLO while it waits for
// the other's HELLO_ACK, so each queues its HELLO again. The block's last HELLO is held by
// the lack of REQ credits until after the block has taken the peer's HELLO_ACK, and a request
// to the peer is rung in that cycle. Its REQ must not overtake that HELLO, whose
// handling at the peer would suppress the REQ's ACK: the request completes done, and no ACK
// is dropped.
TB_TEST(xc_mc_hello_again_first) {
  PeerConfig peer_cfg;
  peer_cfg.hello_ack_latency = 100;
  Bench bench = make_bench(env, {{1, peer_cfg}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.latency_min = fabric.latency_max = 5;
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  // REQ credits stay out from the release on, so that only the first four HELLOs leave
  env.assert_reset(true);
  world.note_reset();
  env.run(4);
  env.assert_reset(false);
  env.run(kResetRelease);
  fabric.credit_hold_until[kVcReq] = ~uint64_t(0);
  fabric.reset_peer(1);
  env.run_until([&] { return peer.dut_hellos > 0; }, 200, "the block's first HELLO at cluster 1");
  env.run_until([&] { return fabric.answer_taken(1); }, 1000, "the peer's HELLO_ACK at the block");
  if (fabric.hellos_to_dut_from(1, peer.reset_cycle) == 0) env.fail("the peer's HELLO came after its HELLO_ACK");
  fabric.set_timeout(3000);
  const int request = ring_checked(world, 0, targets_of(world, local, {{1, 0x0003}}), actions_of(scene, 0, 1));
  env.run(80);
  fabric.credit_hold_until[kVcReq] = 0;

  world.wait_complete(request, 5000);
  expect_cluster_status(world, world.shootdowns[request], 1, 0x0003, model::ST_DONE);
  if (peer.dut_hellos < 2 || peer.dut_hello_cycles.back() <= fabric.answer_taken_cycle(1)) {
    env.fail("the block's last HELLO did not wait past its HELLO_ACK, so the case was not reached");
  }
  fabric.wait_quiet(5000);
  env.run(20);
  const std::vector<uint64_t> entries = drain_log(world);
  if (count_kind(entries, kLogBadAck) != 0) env.fail("an ACK was dropped");
}
