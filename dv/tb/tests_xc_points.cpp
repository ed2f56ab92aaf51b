// =============================================================================
// tests_xc_points.cpp : link corner cases of the distributor and receiver
// =============================================================================

#include <algorithm>
#include <array>
#include <initializer_list>
#include <memory>
#include <utility>

#include "tb_test.h"
#include "tb_world.h"
#include "tb_xc.h"

using namespace tb;
using model::Action;

namespace {

constexpr int      kLogTimeout   = 4;
constexpr int      kLogBadAck    = 8;
constexpr uint32_t kResetTimeout = 0x10000;

// =============================================================================
// Requests, statuses and the error log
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

uint32_t random_harts(Env& env, uint32_t allowed) {
  uint32_t harts = 0;
  while (harts == 0) harts = static_cast<uint32_t>(env.random(0, 0xFFFF)) & allowed;
  return harts;
}

// Every entry of the log, and the entries it lost, whose count is then cleared
std::vector<uint64_t> drain_log_lost(World& world, int& lost) {
  std::vector<uint64_t> entries;
  for (;;) {
    const ApbResult status = world.env.apb().read(kRegErrStatus);
    lost = static_cast<int>(status.data >> 8 & 0xFF);
    if ((status.data & 0x1F) == 0) break;
    const ApbResult low = world.env.apb().read(kRegErrLo);
    const ApbResult high = world.env.apb().read(kRegErrHi);
    entries.push_back(uint64_t(high.data) << 32 | low.data);
  }
  if (world.env.apb().write(kRegErrClear, 1).error) world.env.fail("ERR_CLEAR write refused");
  return entries;
}

// The timeout entry of a request, naming the clusters whose targets timed out
void expect_timeout_entry(World& world, const std::vector<uint64_t>& entries, const Shootdown& shootdown,
                          uint32_t clusters) {
  for (uint64_t entry : entries) {
    if (int(entry >> 60) != kLogTimeout || (entry & 0xFFFF) != shootdown.seq) continue;
    if (int(entry >> 56 & 0xF) != shootdown.initiator || (entry >> 24 & 0xFF) != clusters) {
      world.env.fail(format("timeout entry 0x%016llx of request %u, expected hart %d and clusters 0x%02x",
                            (unsigned long long)entry, unsigned(shootdown.seq), shootdown.initiator, clusters));
    }
    return;
  }
  world.env.fail(format("no timeout entry for request %u", unsigned(shootdown.seq)));
}

// A late-ACK entry of the given cluster and reason
void expect_bad_ack_entry(World& world, uint64_t entry, int cluster, unsigned reason) {
  if (int(entry >> 60) != kLogBadAck || (entry >> 56 & 0xF) != 0 || int(entry >> 17 & 7) != cluster ||
      (entry >> 20 & 3) != reason || (entry >> 22 & ((1ull << 34) - 1)) != 0) {
    world.env.fail(format("late-ACK entry 0x%016llx, expected cluster %d and reason %u", (unsigned long long)entry,
                          cluster, reason));
  }
}

// Every target of a cluster, the own one included, has the given status
void expect_cluster_status(World& world, const Shootdown& shootdown, int cluster, uint32_t harts, uint8_t status) {
  const uint8_t* vector = shootdown.status_bytes.data();
  if (shootdown.status_bytes.size() < 32) world.env.fail(format("request %u has no status vector", unsigned(shootdown.seq)));
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (!(harts >> hart & 1)) continue;
    const uint8_t seen = model::status_of(vector, kClusterHarts * cluster + hart);
    if (seen != status) {
      world.env.fail(format("request %u: hart %d of cluster %d has status %u, expected %u", unsigned(shootdown.seq),
                            hart, cluster, unsigned(seen), unsigned(status)));
    }
  }
}

// =============================================================================
// Counters
// =============================================================================

// Counters 0 to 6 on the given selects, read as differences from start()
class Counters {
 public:
  Counters(World& world, std::initializer_list<uint32_t> selects) : world_(world), selects_(selects) {
    for (size_t counter = 0; counter < selects_.size(); ++counter) {
      world_.select_counter(static_cast<int>(counter), selects_[counter]);
    }
    world_.env.run(kCounterLatency);
    start();
  }

  void start() {
    base_.clear();
    for (size_t counter = 0; counter < selects_.size(); ++counter) {
      base_.push_back(world_.read_counter(static_cast<int>(counter)));
    }
  }

  // Events since start(), once every event has had time to be counted
  uint64_t since(int counter) {
    world_.env.run(kCounterLatency);
    return world_.read_counter(counter) - base_[counter];
  }

 private:
  World& world_;
  std::vector<uint32_t> selects_;
  std::vector<uint64_t> base_;
};

// ACK_DROPPED from a quiet link, against the ACKs that the link model expects dropped
class LateAcks {
 public:
  static constexpr int kCounter = 7;

  LateAcks(World& world, XcFabric& fabric) : world_(world), fabric_(fabric) {
    fabric_.wait_quiet(20000);
    world_.env.run(16);
    world_.select_counter(kCounter, cnt_select(kEvAckDropped, 0));
    world_.env.run(16);
    base_ = world_.read_counter(kCounter);
    late_ = fabric_.late_acks;
    unsure_ = fabric_.late_acks_unsure;
  }

  int check(const char* when) {
    fabric_.wait_quiet(40000);
    world_.env.run(16);
    const int seen = static_cast<int>(world_.read_counter(kCounter) - base_);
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

// Receive-link credits that the block holds, from the flits sent to it and the credits it returned
class RxCreditWatch {
 public:
  explicit RxCreditWatch(Env& env) : state_(std::make_shared<State>()) {
    std::shared_ptr<State> state = state_;
    Env* environment = &env;
    env.samplers.push_back([state, environment] {
      Vpt_top& dut = environment->dut();
      if (environment->in_reset()) {
        state->held = {{0, 0}};
        return;
      }
      for (int vc = 0; vc < 2; ++vc) {
        if (dut.xc_rx_credit_o >> vc & 1) --state->held[vc];
        if (dut.xc_rx_valid_i && int(dut.xc_rx_vc_i & 1) == vc) ++state->held[vc];
        state->most[vc] = std::max(state->most[vc], state->held[vc]);
      }
    });
  }

  int most(int vc) const { return state_->most[vc]; }

 private:
  struct State {
    std::array<int, 2> held{{0, 0}};
    std::array<int, 2> most{{0, 0}};
  };
  std::shared_ptr<State> state_;
};

// Two requests to the peer held by it at once, so no tracker toward it was lost
void expect_both_trackers(World& world, XcFabric& fabric, int cluster, const Scene& scene) {
  Env& env = world.env;
  XcPeer& peer = fabric.peer(cluster);
  fabric.configure(cluster, slow_peer(200, 200));
  const int first = ring_checked(world, 0, targets_of(world, 0, {{cluster, 0x0010}}), actions_of(scene, 2, 1));
  const int second = ring_checked(world, 1 % kNumHarts, targets_of(world, 0, {{cluster, 0x0020}}),
                                  actions_of(scene, 3, 1));
  int most = 0;
  env.run_until([&] {
    most = std::max(most, peer.busy_contexts());
    return world.shootdowns[first].completed && world.shootdowns[second].completed;
  }, 3000, "two requests to the peer on both trackers");
  expect_cluster_status(world, world.shootdowns[first], cluster, 0x0010, model::ST_DONE);
  expect_cluster_status(world, world.shootdowns[second], cluster, 0x0020, model::ST_DONE);
  if (most != kTrackers) env.fail(format("cluster %d held at most %d REQs at a time, expected %d", cluster, most, kTrackers));
}

}  // namespace

// =============================================================================
// Local acknowledgements after a timeout
// =============================================================================

// SD_TIMEOUT is shorter than the L2 sweep of an ASID action, so every local target times out
// and acknowledges afterwards. The late acknowledgements are dropped without a log entry or an
// ACK_DROPPED count, and a request rung right behind completes done from its own.
TB_TEST(xc_local_ack_after_timeout) {
  Bench bench = make_bench(env, {{1, slow_peer(1500, 1500)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  Counters counters(world, {kEvSdTimeout});
  LateAcks late(world, fabric);
  const uint32_t timeout = 40;

  for (int round = 0; round < 3; ++round) {
    const uint32_t harts = round == 0 ? local : random_harts(env, local);
    const int initiator = (round + 1) % kNumHarts;
    std::vector<Action> actions{World::asid_action(1)};
    if (round == 1) actions.push_back(World::addr_action(scene.pages[round], 1));
    scene.remap(round);

    // Timed out, with a remote target in the first round
    fabric.set_timeout(timeout);
    world.model->allow_local_timeout = true;
    const model::TargetMask mask = round == 0 ? targets_of(world, harts, {{1, 0x0003}}) : world.own_targets(harts);
    const int index = ring_checked(world, initiator, mask, actions);
    world.wait_complete(index, 3000);
    world.model->allow_local_timeout = false;
    const Shootdown timed_out = world.shootdowns[index];
    expect_cluster_status(world, timed_out, int(world.cluster), harts, model::ST_TIMEOUT);
    if (round == 0) expect_cluster_status(world, timed_out, 1, 0x0003, model::ST_TIMEOUT);
    // The timer starts at dispatch, which the ports do not show, so 40 cycles are allowed on top
    // of the slot scan for decode, dispatch and the status write
    const uint64_t waited = timed_out.status_aw_cycle - timed_out.last_payload_beat;
    report_figure(format("xc_local_timeout_%d_payload_to_status", round), double(waited), "cycles");
    if (waited < timeout || waited > timeout + 35 + 40) {
      env.fail(format("request %u timed out %llu cycles after its payload, expected %u to %u", unsigned(timed_out.seq),
                      (unsigned long long)waited, timeout, timeout + 35 + 40));
    }

    // Rung while the harts still sweep for the timed-out one; its slot may be the same
    fabric.set_timeout(kResetTimeout);
    scene.remap(4 + round);
    const int behind = ring_checked(world, initiator, world.own_targets(harts), actions_of(scene, 4 + round, 1));
    world.wait_complete(behind, 3000);
    expect_cluster_status(world, world.shootdowns[behind], int(world.cluster), harts, model::ST_DONE);
    scene.warm(local);

    std::vector<uint64_t> entries = drain_log(world);
    if (round == 0) {
      fabric.wait_quiet(5000);
      env.run(20);
      const std::vector<uint64_t> more = drain_log(world);
      entries.insert(entries.end(), more.begin(), more.end());
    }
    const int bad_acks = round == 0 ? 1 : 0;
    if (count_kind(entries, kLogTimeout) != 1 || count_kind(entries, kLogBadAck) != bad_acks ||
        int(entries.size()) != 1 + bad_acks) {
      env.fail(format("round %d: error log holds %zu entries, %d timeouts and %d late ACKs, expected 1 and %d", round,
                      entries.size(), count_kind(entries, kLogTimeout), count_kind(entries, kLogBadAck), bad_acks));
    }
    expect_timeout_entry(world, entries, timed_out, (1u << world.cluster) | (round == 0 ? 1u << 1 : 0u));
    for (uint64_t entry : entries) {
      if (int(entry >> 60) == kLogBadAck) expect_bad_ack_entry(world, entry, 1, 3);
    }
  }

  if (counters.since(0) != 3) env.fail(format("SD_TIMEOUT counted %llu, expected 3", (unsigned long long)counters.since(0)));
  if (late.check("after the local timeouts") != 1) env.fail("ACK_DROPPED counted a local acknowledgement");
}

// =============================================================================
// A HELLO that drops an undispatched context
// =============================================================================

namespace {

// Three local requests of eight long ADDR actions. Each waits until every agent's FIFO has room
// for all of its actions, so the third holds the distributor for about 2,000 cycles after the
// second has left. A REQ of peer 1 arrives in that wait, with the peer's HELLO right behind it,
// and SD_ACTION shows that nothing more was dispatched by the HELLO. Alone, the peer's context
// is the one offered for dispatch, so it is dispatched later and its ACK suppressed. With
// another_ahead a REQ of peer 2 arrives first and holds the offer, so the HELLO drops peer 1's
// context, and SD_REQUEST and SD_ACTION never count it.
void hello_meets_taken_context(Env& env, bool another_ahead) {
  Bench bench = make_bench(env, {{1, PeerConfig()}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.latency_min = fabric.latency_max = 3;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);
  XcPeer& other = fabric.peer(2);
  Counters counters(world, {kEvSdRequest, cnt_select(kEvSdAction, 0)});
  LateAcks late(world, fabric);

  for (int round = 0; round < 3; ++round) {
    fabric.wait_quiet(20000);
    counters.start();
    const int first = ring_checked(world, 0, world.own_targets(local), long_probes(8));
    const int second = ring_checked(world, 1 % kNumHarts, world.own_targets(local), long_probes(8));
    const int third = ring_checked(world, 2 % kNumHarts, world.own_targets(local), long_probes(8));
    env.run_until([&] { return counters.since(1) >= 16; }, 4000, "the second request's dispatch");
    env.run(64 + env.random(0, 100));

    // The third request may be counted when the distributor takes it or when its actions leave,
    // so its count is read here and must not move until the HELLO
    const uint64_t local_counted = counters.since(0);
    if (local_counted != 2 && local_counted != 3) {
      env.fail(format("round %d: SD_REQUEST counted %llu once the second request had left, expected 2 or 3", round,
                      (unsigned long long)local_counted));
    }

    const int ahead_count = another_ahead ? 1 + round : 0;
    if (another_ahead) {
      const int waiting = fabric.issue(2, local, actions_of(scene, round + 4, ahead_count), 1);
      env.run_until([&] { return other.requests[waiting].copies > 0; }, 200, "the other peer's REQ");
      env.run(20);
    }

    // The peer's REQ, then its reset and HELLO on the same channel
    const int count = 1 + (round * 3) % 8;
    const int remote = fabric.issue(1, local, actions_of(scene, round, count), round % kClusterHarts);
    env.run_until([&] { return peer.requests[remote].copies > 0; }, 200, "the peer's REQ");
    fabric.reset_peer(1);
    env.run_until([&] { return fabric.hellos_to_dut_from(1, peer.reset_cycle) > 0; }, 200, "the peer's HELLO");
    const uint64_t at_hello = counters.since(0);
    const uint64_t actions_at_hello = counters.since(1);
    if (at_hello != local_counted || actions_at_hello != 16) {
      env.fail(format("round %d: SD_REQUEST %llu and SD_ACTION %llu when the HELLO arrived, expected %llu and 16, as "
                      "the third local request still waits", round, (unsigned long long)at_hello,
                      (unsigned long long)actions_at_hello, (unsigned long long)local_counted));
    }
    world.wait_complete(first, 10000);
    world.wait_complete(second, 10000);
    world.wait_complete(third, 10000);
    env.run_until([&] { return peer.ready(); }, 5000, "HELLO_ACK to the reset peer");
    fabric.wait_quiet(20000);

    const uint64_t requests = counters.since(0);
    const uint64_t actions = counters.since(1);
    const uint64_t kept = 4;
    const uint64_t kept_actions = 24 + uint64_t(another_ahead ? ahead_count : count);
    if (requests != kept || actions != kept_actions) {
      env.fail_later(format("round %d, peer reset at cycle %llu: SD_REQUEST %llu and SD_ACTION %llu, expected %llu and "
                            "%llu, as peer 1's context is %s", round, (unsigned long long)peer.reset_cycle,
                            (unsigned long long)requests, (unsigned long long)actions, (unsigned long long)kept,
                            (unsigned long long)kept_actions, another_ahead ? "dropped" : "offered and dispatched"));
    }
  }

  // Both directions work after the resets
  scene.remap(0);
  const int after = ring_checked(world, 0, targets_of(world, local, {{1, 0x0003}}), actions_of(scene, 0, 1));
  const int request = fabric.issue(1, local, actions_of(scene, 1, 1), 2);
  world.wait_complete(after, 5000);
  expect_cluster_status(world, world.shootdowns[after], 1, 0x0003, model::ST_DONE);
  env.run_until([&] { return peer.requests[request].acked != 0; }, 5000, "the peer's request after its resets");
  late.check("at the end");
  scene.warm(local);
  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}

}  // namespace

TB_TEST(xc_hello_drops_taken) { hello_meets_taken_context(env, true); }

TB_TEST(xc_hello_drops_lone_context) { hello_meets_taken_context(env, false); }

// =============================================================================
// Remote requests behind a busy distributor
// =============================================================================

// Peers send eight-action REQs while the distributor reads the actions of local eight-action
// requests and waits on full agent FIFOs. Every request is applied once and answered done.
TB_TEST(xc_remote_behind_dispatch) {
  PeerConfig steady;
  steady.ack_delay_min = 4;
  steady.ack_delay_max = 12;
  Bench bench = make_bench(env, {{1, steady}, {2, steady}, {3, steady}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  fabric.latency_min = fabric.latency_max = 2;
  Scene scene(world, 16);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  LateAcks late(world, fabric);

  std::vector<std::pair<int, int>> remote;
  for (int round = 0; round < 10; ++round) {
    for (int page = 0; page < 4; ++page) scene.remap((4 * round + page) % 16);
    const int sweep = ring_checked(world, 0, world.own_targets(local), long_probes(8));
    const int spread = ring_checked(world, 1 % kNumHarts, targets_of(world, local, {{3, 0x0101}}),
                                    actions_of(scene, 4 * round, 8));
    env.run_until([&] { return world.shootdowns[sweep].payload_read; }, 2000, "the first payload");
    env.run(env.random(0, 3 * round));
    for (int cluster = 1; cluster <= 2; ++cluster) {
      remote.push_back({cluster, fabric.issue(cluster, local, actions_of(scene, 4 * round + cluster, 8), cluster)});
    }
    env.run(env.random(0, 30));
    remote.push_back({3, fabric.issue(3, random_harts(env, local), actions_of(scene, 4 * round + 3, 8), 3)});
    world.wait_complete(sweep, 5000);
    world.wait_complete(spread, 5000);
    expect_cluster_status(world, world.shootdowns[spread], int(world.cluster), local, model::ST_DONE);
    expect_cluster_status(world, world.shootdowns[spread], 3, 0x0101, model::ST_DONE);
    fabric.wait_quiet(20000);
    scene.warm(local);
  }
  for (const auto& entry : remote) {
    const PeerRequest& request = fabric.peer(entry.first).requests[entry.second];
    if (!request.acked || request.status != model::ack_status_word(request.harts, world.all_harts_mask())) {
      env.fail(format("request %u of cluster %d: ACK status 0x%08x, expected 0x%08x", unsigned(request.seq), entry.first,
                      request.status, model::ack_status_word(request.harts, world.all_harts_mask())));
    }
  }
  late.check("at the end");
  const std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
}

// =============================================================================
// Receive buffers filled
// =============================================================================

// The fabric holds the ACKs of fourteen requests, two to each peer, and then delivers them back
// to back, the second time while the completion writes wait for the write address channel.
// Then it does the same with ACKs that match no tracker, which the block must log, first alone
// and then while local requests time out and log their own entries.
TB_TEST(xc_rx_ack_buffer_full) {
  PeerConfig quick;
  quick.ack_delay_min = 4;
  quick.ack_delay_max = 8;
  std::vector<std::pair<int, PeerConfig>> peers;
  for (int cluster = 1; cluster < kClusters; ++cluster) peers.push_back({cluster, quick});
  Bench bench = make_bench(env, peers);
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  LateAcks late(world, fabric);
  RxCreditWatch credits(env);

  for (int round = 0; round < 3; ++round) {
    fabric.rx_hold_until[kVcAck] = ~uint64_t(0);
    int sent = 0;
    for (int cluster = 1; cluster < kClusters; ++cluster) sent += fabric.peer(cluster).acks_sent;
    std::vector<std::pair<int, uint32_t>> indices;
    for (int request = 0; request < 2 * (kClusters - 1); ++request) {
      const int cluster = 1 + request % (kClusters - 1);
      const uint32_t harts = random_harts(env, 0xFFFF);
      const uint32_t own = round == 2 ? random_harts(env, local) : 0;
      indices.push_back({ring_checked(world, request % kNumHarts, targets_of(world, own, {{cluster, harts}}),
                                      actions_of(scene, request, 1)),
                         harts});
    }
    env.run_until([&] {
      int now = 0;
      for (int cluster = 1; cluster < kClusters; ++cluster) now += fabric.peer(cluster).acks_sent;
      return now == sent + 2 * (kClusters - 1);
    }, 3000, "every peer's ACKs held by the fabric");
    env.run(20);

    if (round == 1) env.axi().cfg.aw_ready = 0.0;
    fabric.rx_hold_until[kVcAck] = 0;
    if (round == 1) {
      env.run(200);
      env.axi().cfg.aw_ready = 1.0;
    }
    world.wait_all_complete(5000);
    for (size_t request = 0; request < indices.size(); ++request) {
      const int cluster = 1 + int(request) % (kClusters - 1);
      expect_cluster_status(world, world.shootdowns[indices[request].first], cluster, indices[request].second,
                            model::ST_DONE);
    }
  }
  std::vector<uint64_t> entries = drain_log(world);
  if (!entries.empty()) env.fail(format("error log holds %zu entries, expected none", entries.size()));
  late.check("after the live ACKs");

  // Each peer's live ACK, then two that match no tracker, all delivered back to back. The link
  // model does not count raw ACKs, so ACK_DROPPED is compared with them here.
  Counters dropped(world, {kEvAckDropped});
  fabric.rx_hold_until[kVcAck] = ~uint64_t(0);
  std::vector<int> live;
  for (int cluster = 1; cluster < kClusters; ++cluster) {
    live.push_back(ring_checked(world, cluster % kNumHarts, targets_of(world, 0, {{cluster, 0x0001}}),
                                actions_of(scene, cluster, 1)));
  }
  env.run_until([&] {
    for (int cluster = 1; cluster < kClusters; ++cluster) {
      if (fabric.peer(cluster).busy_contexts() != 0) return false;
    }
    return true;
  }, 3000, "every peer's ACK held by the fabric");
  for (int cluster = 1; cluster < kClusters; ++cluster) {
    for (int tracker = 0; tracker < kTrackers; ++tracker) {
      XcMessage stray;
      stray.type = kXcAck;
      stray.src = cluster;
      stray.dst = fabric.cluster;
      stray.tracker = tracker;
      stray.seq = static_cast<uint16_t>(0x4000 + 16 * cluster + tracker);
      fabric.inject_raw(cluster, kVcAck, stray.flits(), {3});
    }
  }
  env.run(20);
  fabric.rx_hold_until[kVcAck] = 0;
  for (int index : live) world.wait_complete(index, 3000);
  for (size_t request = 0; request < live.size(); ++request) {
    expect_cluster_status(world, world.shootdowns[live[request]], 1 + int(request), 0x0001, model::ST_DONE);
  }
  fabric.wait_quiet(5000);
  env.run(20);
  entries = drain_log(world);
  if (int(entries.size()) != kTrackers * (kClusters - 1)) {
    env.fail(format("error log holds %zu entries, expected %d late ACKs", entries.size(), kTrackers * (kClusters - 1)));
  }
  for (uint64_t entry : entries) {
    const int cluster = int(entry >> 17 & 7);
    const unsigned reason = unsigned(entry >> 20 & 3);
    expect_bad_ack_entry(world, entry, cluster, reason == 2 ? 2 : 1);
    if (cluster == 0 || (entry & 0xFFFF) != 0x4000u + 16u * unsigned(cluster) + unsigned(entry >> 16 & 1)) {
      env.fail(format("late-ACK entry 0x%016llx names no injected ACK", (unsigned long long)entry));
    }
  }
  if (dropped.since(0) != entries.size()) {
    env.fail(format("ACK_DROPPED counted %llu, expected %zu", (unsigned long long)dropped.since(0), entries.size()));
  }

  // Unmatched ACKs again, while local requests time out, so that the late-ACK and timeout
  // entries meet at the log. The log holds 16 entries and counts the rest as lost.
  Counters events(world, {kEvAckDropped, kEvSdTimeout});
  const int flood = 6;
  const int expiring = 6;
  const int rounds = 4;
  world.model->allow_local_timeout = true;
  for (int round = 0; round < rounds; ++round) {
    fabric.rx_hold_until[kVcAck] = ~uint64_t(0);
    for (int cluster = 1; cluster < kClusters; ++cluster) {
      for (int ack = 0; ack < flood; ++ack) {
        XcMessage stray;
        stray.type = kXcAck;
        stray.src = cluster;
        stray.dst = fabric.cluster;
        stray.tracker = ack & 1;
        stray.seq = static_cast<uint16_t>(0x5000 + 0x100 * round + 16 * cluster + ack);
        fabric.inject_raw(cluster, kVcAck, stray.flits(), {3});
      }
    }
    fabric.set_timeout(5);
    std::vector<int> expired;
    for (int request = 0; request < expiring; ++request) {
      expired.push_back(ring_checked(world, request % kNumHarts, world.own_targets(local), {World::asid_action(1)}));
    }
    env.run(10 * round);
    fabric.rx_hold_until[kVcAck] = 0;
    for (int index : expired) {
      world.wait_complete(index, 3000);
      expect_cluster_status(world, world.shootdowns[index], int(world.cluster), local, model::ST_TIMEOUT);
    }
    fabric.set_timeout(kResetTimeout);
    fabric.wait_quiet(5000);
    env.run(400);

    int lost = 0;
    entries = drain_log_lost(world, lost);
    const int late_entries = count_kind(entries, kLogBadAck);
    const int timeout_entries = count_kind(entries, kLogTimeout);
    if (late_entries + timeout_entries != int(entries.size()) ||
        int(entries.size()) + lost != flood * (kClusters - 1) + expiring) {
      env.fail(format("round %d: error log held %zu entries (%d late ACKs, %d timeouts) and lost %d, expected %d in all",
                      round, entries.size(), late_entries, timeout_entries, lost, flood * (kClusters - 1) + expiring));
    }
    for (uint64_t entry : entries) {
      if (int(entry >> 60) == kLogBadAck) {
        expect_bad_ack_entry(world, entry, int(entry >> 17 & 7), (entry >> 20 & 3) == 2 ? 2 : 1);
      } else if ((entry >> 24 & 0xFF) != (1u << world.cluster)) {
        env.fail(format("timeout entry 0x%016llx does not name the own cluster alone", (unsigned long long)entry));
      }
    }
  }
  world.model->allow_local_timeout = false;
  if (events.since(0) != uint64_t(rounds * flood * (kClusters - 1)) || events.since(1) != uint64_t(rounds * expiring)) {
    env.fail(format("ACK_DROPPED counted %llu and SD_TIMEOUT %llu, expected %d and %d",
                    (unsigned long long)events.since(0), (unsigned long long)events.since(1),
                    rounds * flood * (kClusters - 1), rounds * expiring));
  }

  report_figure("xc_rx_ack_credits_held", double(credits.most(kVcAck)), "flits");
  if (credits.most(kVcAck) != kLinkBuffer) {
    env.fail(format("the block held at most %d ACK-channel credits, so its buffer never filled", credits.most(kVcAck)));
  }
}

// A peer's eight-action REQ sent while the block is in reset arrives after it, and the peer
// sends it again on the block's HELLO. The copy waits at the head of the block's REQ channel
// for its context, with REQs of two other peers behind it, so the receive buffer fills.
TB_TEST(xc_rx_req_buffer_full) {
  PeerConfig first_cfg;
  first_cfg.req_latency = 300;
  first_cfg.ack_delay_min = first_cfg.ack_delay_max = 200;
  PeerConfig later = first_cfg;
  later.req_latency = 320;
  Bench bench = make_bench(env, {{1, first_cfg}, {2, later}, {3, later}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);
  const int ignored = peer.acks_ignored;
  RxCreditWatch credits(env);

  env.assert_reset(true);
  world.note_reset();
  const int copied = fabric.issue(1, local, actions_of(scene, 0, 8), 3);
  env.run(4);
  env.assert_reset(false);
  env.run(kResetRelease);
  env.run_until([&] { return peer.requests[copied].copies == 2; }, 1000, "the copy after the block's HELLO");
  std::vector<std::pair<int, int>> behind;
  for (int cluster = 2; cluster <= 3; ++cluster) {
    behind.push_back({cluster, fabric.issue(cluster, local, actions_of(scene, cluster, 8), cluster)});
  }
  fabric.wait_handshake();
  env.run_until([&] {
    for (const auto& entry : behind) {
      if (!fabric.peer(entry.first).requests[entry.second].acked) return false;
    }
    return peer.requests[copied].acked != 0;
  }, 5000, "the ACKs of every request");
  env.run_until([&] { return peer.acks_ignored > ignored; }, 3000, "the ACK of the copy");
  fabric.wait_quiet(5000);
  if (peer.acks_ignored != ignored + 1) {
    env.fail(format("the peer took %d second ACKs, expected one for the copy", peer.acks_ignored - ignored));
  }
  report_figure("xc_rx_req_credits_held", double(credits.most(kVcReq)), "flits");
  if (credits.most(kVcReq) != kLinkBuffer) {
    env.fail(format("the block held at most %d REQ-channel credits, so its buffer never filled", credits.most(kVcReq)));
  }
  world.drain();
  scene.warm(local);
  const std::vector<uint64_t> entries = drain_log(world);
  if (count_kind(entries, kLogBadAck) != 0 || count_kind(entries, kLogTimeout) != 0) {
    env.fail(format("error log holds %zu entries, expected no timeout and no late ACK", entries.size()));
  }
}

// =============================================================================
// Timeouts on the transmit side
// =============================================================================

// Requests to one peer only, with SD_TIMEOUT of 1 to 4 cycles, so that the timer fires in the
// cycles around the pick of the REQ for sending. The timer reaches a slot once every pass of
// the slot scan, so the doorbells are spread over 32 cycles to meet every phase of it. A REQ
// that did leave is answered late, frees its tracker and is logged. Every request times out,
// and no tracker is lost.
TB_TEST(xc_timeout_at_pick) {
  Bench bench = make_bench(env, {{1, slow_peer(100, 100)}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 4);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  Counters counters(world, {kEvSdTimeout});
  LateAcks late(world, fabric);

  const int rounds = 128;
  int sent = 0;
  std::vector<int> indices;
  std::vector<uint64_t> entries;
  for (int round = 0; round < rounds; ++round) {
    fabric.set_timeout(1 + (round / 32) % 4);
    env.run(round % 32);
    const uint32_t harts = 1u << (round % kClusterHarts);
    const int index = ring_checked(world, round % kNumHarts, targets_of(world, 0, {{1, harts}}),
                                   actions_of(scene, round, 1 + round % 3));
    world.wait_complete(index, 1000);
    expect_cluster_status(world, world.shootdowns[index], 1, harts, model::ST_TIMEOUT);
    indices.push_back(index);

    // The log holds 16 entries, so it is read every round
    const std::vector<uint64_t> more = drain_log(world);
    entries.insert(entries.end(), more.begin(), more.end());
  }
  fabric.set_timeout(kResetTimeout);
  fabric.wait_quiet(10000);
  env.run(20);
  const std::vector<uint64_t> more = drain_log(world);
  entries.insert(entries.end(), more.begin(), more.end());
  for (int index : indices) {
    const XcFabric::RemoteTrack* track = fabric.track(index, 1);
    sent += track && track->sends > 0;
  }
  report_figure("xc_timeout_at_pick_reqs_sent", double(sent), "REQs");
  report_figure("xc_timeout_at_pick_reqs_cancelled", double(rounds - sent), "REQs");

  if (count_kind(entries, kLogTimeout) != rounds || count_kind(entries, kLogBadAck) != sent ||
      int(entries.size()) != rounds + sent) {
    env.fail(format("error log held %zu entries, %d timeouts and %d late ACKs, expected %d and %d", entries.size(),
                    count_kind(entries, kLogTimeout), count_kind(entries, kLogBadAck), rounds, sent));
  }
  for (int index : indices) expect_timeout_entry(world, entries, world.shootdowns[index], 1u << 1);
  for (uint64_t entry : entries) {
    if (int(entry >> 60) == kLogBadAck) expect_bad_ack_entry(world, entry, 1, 3);
  }
  if (counters.since(0) != uint64_t(rounds)) {
    env.fail(format("SD_TIMEOUT counted %llu, expected %d", (unsigned long long)counters.since(0), rounds));
  }
  if (late.check("after the timeouts") != sent) env.fail("ACK_DROPPED differs from the REQs answered late");
  expect_both_trackers(world, fabric, 1, scene);
}

// A peer resets and loses both REQs of the block. Its HELLO reaches the block while the block
// has no REQ credit, so both copies wait, and one request times out while its copy waits. That
// frees its tracker at once; the other copy leaves when credits return and completes done.
TB_TEST(xc_timeout_cancels_resend) {
  Bench bench = make_bench(env, {{1, slow_peer(3000, 3000)}, {2, PeerConfig()}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  XcPeer& peer = fabric.peer(1);
  Counters counters(world, {kEvSdTimeout});
  LateAcks late(world, fabric);

  // The second request is rung 800 cycles after the first, so that it outlives the first's timeout
  const uint32_t timeout = 1500;
  fabric.set_timeout(timeout);
  const int first = ring_checked(world, 0, targets_of(world, local, {{1, 0x0001}}), actions_of(scene, 0, 1));
  const uint64_t start = world.shootdowns[first].doorbell_cycle;
  env.run_until([&] { return env.cycle() >= start + 800; }, 1000, "the second doorbell");
  const int second = ring_checked(world, 1 % kNumHarts, targets_of(world, local, {{1, 0x0002}}), actions_of(scene, 1, 1));
  env.run_until([&] { return peer.busy_contexts() == kTrackers; }, 2000, "both REQs at the peer");

  // The block uses up its REQ credits inside an eight-action REQ; then the peer resets
  fabric.credit_hold_until[kVcReq] = ~uint64_t(0);
  const int blocker = ring_checked(world, 2 % kNumHarts, targets_of(world, 0, {{2, 0x0001}}), actions_of(scene, 0, 8));
  env.run_until([&] { return fabric.dut_inside(kVcReq) && fabric.dut_credits(kVcReq) == 0; }, 1000,
                "the block inside a REQ without credits");
  env.run_until([&] { return env.cycle() >= start + 1100; }, 1000, "the peer's reset");
  fabric.configure(1, slow_peer(100, 100));
  fabric.reset_peer(1);
  env.run_until([&] { return fabric.hellos_to_dut_from(1, peer.reset_cycle) > 0; }, 300, "the peer's HELLO at the block");
  world.wait_complete(first, 1000);
  expect_cluster_status(world, world.shootdowns[first], 1, 0x0001, model::ST_TIMEOUT);
  if (world.shootdowns[second].completed) env.fail("the second request completed while its copy could not leave");

  // Credits back: the second copy leaves, the first never does
  env.run(20);
  fabric.credit_hold_until[kVcReq] = 0;
  world.wait_complete(blocker, 3000);
  world.wait_complete(second, 3000);
  expect_cluster_status(world, world.shootdowns[second], 1, 0x0002, model::ST_DONE);
  env.run_until([&] { return peer.ready(); }, 3000, "HELLO_ACK to the reset peer");
  const XcFabric::RemoteTrack* cancelled = fabric.track(first, 1);
  const XcFabric::RemoteTrack* resent = fabric.track(second, 1);
  if (!cancelled || cancelled->sends != 1) env.fail("the timed-out request was sent again after the HELLO");
  if (!resent || resent->sends != 2) env.fail("the second request was not sent again after the HELLO");
  fabric.wait_quiet(10000);
  env.run(20);

  std::vector<uint64_t> entries = drain_log(world);
  if (count_kind(entries, kLogTimeout) != 1 || entries.size() != 1) {
    env.fail(format("error log holds %zu entries, expected the one timeout", entries.size()));
  }
  expect_timeout_entry(world, entries, world.shootdowns[first], 1u << 1);
  if (counters.since(0) != 1) env.fail("SD_TIMEOUT did not count the one timeout");
  late.check("after the resend");
  expect_both_trackers(world, fabric, 1, scene);
}
