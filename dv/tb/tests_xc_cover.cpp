// =============================================================================
// tests_xc_cover.cpp : link cases of the unhit cover points
// =============================================================================

#include <vector>

#include "tb_test.h"
#include "tb_world.h"
#include "tb_xc.h"

using namespace tb;
using model::Action;

namespace {

constexpr int      kLogTimeout   = 4;
constexpr int      kLogBadAck    = 8;
constexpr int      kSlots        = 32;
constexpr uint32_t kQuietTimeout = 0x10000;

// =============================================================================
// Statuses
// =============================================================================

// Status of every target of one cluster
uint8_t cluster_status(World& world, const Shootdown& shootdown, int cluster, uint32_t harts) {
  uint8_t seen = 0xFF;
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (!(harts >> hart & 1)) continue;
    const uint8_t status = model::status_of(shootdown.status_bytes.data(), kClusterHarts * cluster + hart);
    if (seen != 0xFF && status != seen) {
      world.env.fail(format("request %u: targets of cluster %d with statuses %u and %u", unsigned(shootdown.seq),
                            cluster, unsigned(seen), unsigned(status)));
    }
    seen = status;
  }
  return seen;
}

}  // namespace

// =============================================================================
// A matched ACK meets the request's timeout
// =============================================================================

// One request to peer 1 per round, whose ACK comes back a fixed time after
// its REQ. The time steps by one cycle a round across the window in which the
// slot scan times the request out, so that in some round the timeout falls in
// the cycle in which the matched ACK waits for the distributor. Each request
// completes either done or timed out, a timed-out one with its log entry and
// its ACK logged as late, and no tracker is lost.
TB_TEST(xc_cover_ack_meets_timeout) {
  Bench bench = make_bench(env, {{1, slow_peer(100, 100)}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.latency_min = fabric.latency_max = 3;
  fabric.credit_delay_min = fabric.credit_delay_max = 1;
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);

  // The ACK is timed from the REQ's arrival at the peer; the sweep spans two scan passes
  const uint32_t timeout = 200;
  fabric.set_timeout(timeout);
  const int rounds = 3 * kSlots;
  int timed_out = 0;
  int done = 0;
  for (int round = 0; round < rounds; ++round) {
    const uint64_t delay = timeout - 40 + uint64_t(round % (2 * kSlots)) + uint64_t(round / (2 * kSlots));
    fabric.configure(1, slow_peer(delay, delay));
    env.run(round % 7);
    const int index = ring_checked(world, round % kNumHarts, remote_targets(world, 0, 1, 0x0001),
                                   actions_of(scene, round, 1));
    world.wait_complete(index, 2000);
    const uint8_t status = cluster_status(world, world.shootdowns[index], 1, 0x0001);
    if (status == model::ST_TIMEOUT) {
      ++timed_out;
    } else if (status == model::ST_DONE) {
      ++done;
    } else {
      env.fail(format("round %d: peer target has status %u", round, unsigned(status)));
    }
    fabric.wait_quiet(2000);

    // Timeouts and late ACKs only, and never more than one of each a round
    const std::vector<uint64_t> entries = drain_log(world);
    if (int(entries.size()) != count_kind(entries, kLogTimeout) + count_kind(entries, kLogBadAck) ||
        count_kind(entries, kLogTimeout) > 1 || count_kind(entries, kLogBadAck) > 1) {
      env.fail(format("round %d: error log holds %zu entries of other kinds or too many", round, entries.size()));
    }
  }
  fabric.set_timeout(kQuietTimeout);
  env.note(format("%d requests timed out and %d done", timed_out, done));
  if (timed_out == 0 || done == 0) env.fail("the sweep did not reach both sides of the timeout");

  // Both trackers toward the peer are free
  fabric.configure(1, PeerConfig());
  const int first = ring_checked(world, 0, remote_targets(world, local, 1, 0x0001), actions_of(scene, 0, 1));
  const int second = ring_checked(world, 1 % kNumHarts, remote_targets(world, local, 1, 0x0002), actions_of(scene, 1, 1));
  world.wait_complete(first, 3000);
  world.wait_complete(second, 3000);
  if (cluster_status(world, world.shootdowns[first], 1, 0x0001) != model::ST_DONE ||
      cluster_status(world, world.shootdowns[second], 1, 0x0002) != model::ST_DONE) {
    env.fail("a tracker toward the peer was lost in the sweep");
  }
}

// =============================================================================
// A HELLO handled in the cycle of a timeout
// =============================================================================

namespace {

// One request per round to the timing cluster, which answers only after the
// timeout, and a reset of the greeting cluster whose HELLO reaches the block a cycle later
// each round, across two passes of the slot scan around the request's
// timeout. With one cluster for both, the timeout and the HELLO are of the
// same destination, and a request timed out in the HELLO's cycle must not be
// sent again. Each request completes timed out, or done from the copy sent
// after the HELLO. Every HELLO is answered, and a late ACK of the timing
// cluster frees its tracker.
void hello_meets_timeout(Env& env, int greeting, int timing) {
  const uint32_t timeout = 160;
  const PeerConfig holding = slow_peer(timeout + 200, timeout + 200);
  Bench bench = make_bench(env, {{1, PeerConfig()}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.latency_min = fabric.latency_max = 3;
  fabric.credit_delay_min = fabric.credit_delay_max = 1;
  XcPeer& peer = fabric.peer(greeting);
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  fabric.set_timeout(timeout);
  const int rounds = 2 * kSlots + 8;
  int resent = 0;
  for (int round = 0; round < rounds; ++round) {
    fabric.configure(timing, holding);
    const int index = ring_checked(world, round % kNumHarts, remote_targets(world, 0, timing, 0x0001),
                                   actions_of(scene, round, 1));
    env.run_until([&] { return world.shootdowns[index].payload_read; }, 1000, "the payload read");
    const uint64_t start = env.cycle();
    const uint64_t reset_at = start + timeout - 24 + uint64_t(round);
    env.run_until([&] { return env.cycle() >= reset_at; }, 2 * timeout + 200, "the peer's reset");
    if (greeting == timing) fabric.configure(greeting, PeerConfig());
    fabric.reset_peer(greeting);

    world.wait_complete(index, 3000);
    const uint8_t status = cluster_status(world, world.shootdowns[index], timing, 0x0001);
    if (status != model::ST_TIMEOUT && status != model::ST_DONE) {
      env.fail(format("round %d: target of cluster %d has status %u", round, timing, unsigned(status)));
    }
    const XcFabric::RemoteTrack* track = fabric.track(index, timing);
    if (track && track->sends > 1) ++resent;
    env.run_until([&] { return peer.ready(); }, 3000, "the HELLO_ACK to the peer");
    fabric.wait_quiet(4000);

    const std::vector<uint64_t> entries = drain_log(world);
    if (int(entries.size()) != count_kind(entries, kLogTimeout) + count_kind(entries, kLogBadAck)) {
      env.fail(format("round %d: error log holds entries of other kinds than timeout and late ACK", round));
    }
  }
  fabric.set_timeout(kQuietTimeout);
  env.note(format("%d of %d requests sent again after the HELLO", resent, rounds));

  // Both directions work after the sweep
  scene.remap(0);
  const int after = ring_checked(world, 0, remote_targets(world, local, greeting, 0x0003), actions_of(scene, 0, 1));
  world.wait_complete(after, 3000);
  if (cluster_status(world, world.shootdowns[after], greeting, 0x0003) != model::ST_DONE) {
    env.fail("request to the greeting peer not done after the sweep");
  }
  const int request = fabric.issue(greeting, local, actions_of(scene, 1, 1), 2);
  env.run_until([&] { return peer.requests[request].acked != 0; }, 3000, "the peer's request after the sweep");
}

}  // namespace

TB_TEST(xc_cover_hello_timeout_same) { hello_meets_timeout(env, 1, 1); }

TB_TEST(xc_cover_hello_timeout_other) { hello_meets_timeout(env, 1, 2); }

// =============================================================================
// A second HELLO while the first one's context is applied
// =============================================================================

namespace {

// Two local requests of eight long ADDR actions fill the agents' FIFOs, so
// that the second waits for room in every agent's FIFO for about 2,000
// cycles before its actions leave. A REQ of peer 1 arrives in that wait, is offered, and its HELLO marks
// it for a suppressed ACK. The peer is reset again, so a second HELLO arrives
// while that context is still applied and the first HELLO_ACK still waits
// for it: right behind the first HELLO, or after a pause. One HELLO_ACK with
// the latest generation answers both, and every request completes done.
void hello_twice_in_dispatch(Env& env, uint64_t pause) {
  Bench bench = make_bench(env, {{1, PeerConfig()}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.latency_min = fabric.latency_max = 3;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);

  for (int round = 0; round < 3; ++round) {
    fabric.wait_quiet(20000);
    const int first = ring_checked(world, 0, world.own_targets(local), long_probes(8));
    const int second = ring_checked(world, 1 % kNumHarts, world.own_targets(local), long_probes(8));
    env.run_until([&] { return world.shootdowns[second].payload_read; }, 3000, "the second payload");
    env.run(300 + env.random(0, 100));

    // The REQ, then two resets of the peer
    const int remote = fabric.issue(1, local, actions_of(scene, round, 1 + round), round % kClusterHarts);
    env.run_until([&] { return peer.requests[remote].copies > 0; }, 200, "the peer's REQ");
    fabric.reset_peer(1);
    env.run_until([&] { return fabric.hellos_to_dut_from(1, peer.reset_cycle) > 0; }, 200, "the first HELLO");
    env.run(pause + env.random(0, 3));
    if (!peer.own_hello_pending) env.fail(format("round %d: HELLO_ACK taken before the second reset", round));
    fabric.reset_peer(1);
    env.run_until([&] { return fabric.hellos_to_dut_from(1, peer.reset_cycle) > 0; }, 200, "the second HELLO");
    if (world.shootdowns[second].completed) env.fail(format("round %d: the local dispatch ended before the second HELLO", round));

    world.wait_complete(first, 10000);
    world.wait_complete(second, 10000);
    env.run_until([&] { return peer.ready(); }, 5000, "HELLO_ACK to the twice reset peer");
    fabric.wait_quiet(20000);
  }

  // Both directions work after the resets
  scene.remap(0);
  const int after = ring_checked(world, 0, remote_targets(world, local, 1, 0x0003), actions_of(scene, 0, 1));
  const int request = fabric.issue(1, local, actions_of(scene, 1, 1), 2);
  world.wait_complete(after, 5000);
  if (cluster_status(world, world.shootdowns[after], 1, 0x0003) != model::ST_DONE) {
    env.fail("request to the peer not done after its resets");
  }
  env.run_until([&] { return peer.requests[request].acked != 0; }, 5000, "the peer's request after its resets");
  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}

}  // namespace

TB_TEST(xc_cover_hello_drops_taken) { hello_twice_in_dispatch(env, 0); }

TB_TEST(xc_cover_hello_behind_wait) { hello_twice_in_dispatch(env, 150); }

// =============================================================================
// An action read meets an action write
// =============================================================================

// Peers 1 and 2 send eight-action REQs to the idle block, the second a cycle
// later each round, so that the distributor reads the first REQ's actions
// while the second REQ's action flits are written, in every relative phase
// from right behind the first REQ's tail to well after it. Every REQ is
// applied once and answered done.
TB_TEST(xc_cover_read_meets_write) {
  PeerConfig steady;
  steady.ack_delay_min = 4;
  steady.ack_delay_max = 4;
  Bench bench = make_bench(env, {{1, steady}, {2, steady}, {3, steady}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.latency_min = fabric.latency_max = 2;
  fabric.rx_gap = 0.0;
  Scene scene(world, 16);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);

  // The second REQ starts behind the first one's tail up to 47 cycles after it
  std::vector<std::pair<int, int>> remote;
  for (int round = 0; round < 64; ++round) {
    fabric.wait_quiet(4000);
    remote.push_back({1, fabric.issue(1, local, actions_of(scene, round, 8), 1)});
    env.run(uint64_t(round));
    remote.push_back({2, fabric.issue(2, local, actions_of(scene, round + 8, 8), 2)});
  }
  fabric.wait_quiet(8000);

  // Then REQs of random length from three peers at random times, with gaps on the link
  fabric.rx_gap = 0.3;
  for (int round = 0; round < 96; ++round) {
    const int cluster = 1 + static_cast<int>(env.random(0, 2));
    remote.push_back({cluster, fabric.issue(cluster, local, actions_of(scene, round, 1 + static_cast<int>(env.random(0, 7))),
                                            cluster)});
    env.run(env.random(0, 30));
  }
  fabric.wait_quiet(20000);
  for (const auto& entry : remote) {
    const PeerRequest& request = fabric.peer(entry.first).requests[entry.second];
    const uint32_t expected = model::ack_status_word(request.harts, world.all_harts_mask());
    if (!request.acked || request.status != expected) {
      env.fail(format("request %u of cluster %d: ACK status 0x%08x, expected 0x%08x", unsigned(request.seq),
                      entry.first, request.status, expected));
    }
  }
  scene.warm(local);
  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}

// Peer 1 sends two REQs of eight long ADDR actions. The first fills the
// agents' FIFOs, so the distributor reads the second one's actions one at a
// time as the agents retire theirs. Meanwhile the other six peers send two
// eight-action REQs each, spread over the reads, with a different phase in
// each round. Every REQ is applied once and answered done.
TB_TEST(xc_cover_read_behind_full_agents) {
  PeerConfig steady;
  steady.ack_delay_min = 4;
  steady.ack_delay_max = 4;
  std::vector<std::pair<int, PeerConfig>> peers;
  for (int cluster = 1; cluster < kClusters; ++cluster) peers.push_back({cluster, steady});
  Bench bench = make_bench(env, peers);
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.latency_min = fabric.latency_max = 2;
  fabric.rx_gap = 0.0;
  Scene scene(world, 16);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& holder = fabric.peer(1);

  std::vector<std::pair<int, int>> remote;
  for (int round = 0; round < 8; ++round) {
    fabric.wait_quiet(20000);
    const int first = fabric.issue(1, local, long_probes(8), 1);
    const int second = fabric.issue(1, local, long_probes(8), 1);
    remote.push_back({1, first});
    remote.push_back({1, second});
    env.run_until([&] { return holder.requests[second].copies > 0; }, 400, "both long REQs");
    env.run(200 + 37 * uint64_t(round));

    // Two REQs of each other peer, about one every 18 cycles
    for (int copy = 0; copy < 2; ++copy) {
      for (int cluster = 2; cluster < kClusters; ++cluster) {
        remote.push_back({cluster, fabric.issue(cluster, local, actions_of(scene, round + cluster, 8), cluster)});
        env.run(18 + uint64_t(round % 2));
      }
    }
  }
  fabric.wait_quiet(40000);
  for (const auto& entry : remote) {
    const PeerRequest& request = fabric.peer(entry.first).requests[entry.second];
    const uint32_t expected = model::ack_status_word(request.harts, world.all_harts_mask());
    if (!request.acked || request.status != expected) {
      env.fail(format("request %u of cluster %d: ACK status 0x%08x, expected 0x%08x", unsigned(request.seq),
                      entry.first, request.status, expected));
    }
  }
  scene.warm(local);
  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}
