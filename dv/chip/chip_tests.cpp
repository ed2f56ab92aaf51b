// =============================================================================
// chip_tests.cpp : eight-cluster tests
// =============================================================================

#include <algorithm>
#include <array>

#include "chip_test.h"
#include "chip_world.h"

using namespace chip;
using tb::format;

namespace {

// Probes every tracked page on a request's targets once it completes
void probe_on_complete(ChipWorld& world, int index) {
  world.requests[index].on_complete = [&world](Request& request) { world.probe_targets(request); };
}

}  // namespace

// =============================================================================
// Bring-up
// =============================================================================

// Registers and translations on every hart, and one local request per cluster
CHIP_TEST(chip_smoke) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.start_traffic(0.2);
  env.run(1000);

  std::vector<uint64_t> pages;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    pages.push_back(world.track(cluster));
    for (int hart = 0; hart < kHarts; ++hart) world.probe(cluster, hart, pages.back());
  }
  world.drain();
  world.start_traffic(0.2);

  std::vector<int> local;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    const uint64_t page = pages[cluster];
    const int gen = world.remap(page);
    const int hart = cluster % kHarts;
    local.push_back(world.ring(cluster, hart, world.every_hart(1u << cluster), {ChipWorld::addr_action(page)},
                               {{page, gen}}));
    probe_on_complete(world, local.back());
  }
  world.wait_all();
  world.stop_traffic();
  world.drain();
  for (int index : local) {
    if (world.requests[index].seq != 1) env.fail("first request of a cluster not numbered 1");
  }
  if (world.probes_answered < 2u * kClusters * kHarts) env.fail("probes not answered");
}

// Every cluster greets every other one after the cold reset, with generation 1
// on the REQ channel, and is answered
CHIP_TEST(chip_hello) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.wait_links();
  env.run(500);
  std::array<std::array<int, kClusters>, kClusters> hello{};
  std::array<std::array<int, kClusters>, kClusters> answer{};
  for (const Message& message : env.fabric().delivered) {
    if (message.type != kMsgHello && message.type != kMsgHelloAck) {
      env.fail(format("message type %d from %d to %d on an idle chip", message.type, message.source, message.dest));
    }
    if (int(message.flits[0] >> 11 & 0xF) != 1) {
      env.fail(format("message type %d from %d to %d of generation %d after the cold reset", message.type,
                      message.source, message.dest, int(message.flits[0] >> 11 & 0xF)));
    }
    ++(message.type == kMsgHello ? hello : answer)[message.source][message.dest];
  }
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int peer = 0; peer < kClusters; ++peer) {
      if (peer == cluster) continue;
      // A HELLO that finds its receiver still waiting for a HELLO_ACK is answered with another
      // HELLO, so two clusters can greet each other a few times before their HELLO_ACKs arrive
      if (hello[cluster][peer] < 1 || hello[cluster][peer] > 4 || answer[peer][cluster] < 1 ||
          answer[peer][cluster] > hello[cluster][peer]) {
        env.fail(format("cluster %d sent %d HELLOs to cluster %d and got %d HELLO_ACKs", cluster, hello[cluster][peer],
                        peer, answer[peer][cluster]));
      }
    }
  }
  if (!env.fabric().dropped.empty()) env.fail("a message was dropped with every cluster out of reset");
}

// =============================================================================
// Requests across the chip
// =============================================================================

// One initiator to every hart of every cluster, then every cluster at once
CHIP_TEST(chip_eight_clusters) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(20000);
  std::vector<uint64_t> pages;
  for (int index = 0; index <= kClusters; ++index) pages.push_back(world.track(index));
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) {
      for (uint64_t page : pages) world.probe(cluster, hart, page);
    }
  }
  world.drain();
  world.start_traffic(0.2);

  // One initiator
  const int initiator = static_cast<int>(env.options.seed % kClusters);
  const int hart = static_cast<int>(env.options.seed / kClusters % kHarts);
  // Target bits of harts that the other clusters do not have are answered as not targeted
  model::TargetMask targets = world.every_hart();
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (cluster != initiator && kHarts < 16) model::set_target(targets, target_of(cluster, kHarts + cluster % (16 - kHarts)));
  }
  int gen = world.remap(pages[0]);
  const int single = world.ring(initiator, hart, targets, {ChipWorld::addr_action(pages[0])}, {{pages[0], gen}});
  probe_on_complete(world, single);
  world.wait_complete(single);
  report_figure("chip_eight_cluster_latency", double(world.requests[single].latency()), "cycles");

  // Every cluster in the same cycle, each remapping its own page
  std::vector<int> every;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    const uint64_t page = pages[cluster + 1];
    gen = world.remap(page);
    every.push_back(world.ring(cluster, (cluster + hart) % kHarts, world.every_hart(),
                               {ChipWorld::addr_action(page)}, {{page, gen}}));
    probe_on_complete(world, every.back());
  }
  world.wait_all();
  uint64_t worst = 0;
  for (int index : every) {
    const Request& request = world.requests[index];
    if (request.doorbell_cycle != world.requests[every[0]].doorbell_cycle) {
      env.fail("the eight doorbells were not rung in one cycle");
    }
    worst = std::max(worst, request.latency());
  }
  report_figure("chip_every_cluster_latency", double(worst), "cycles");

  // Every hart sees every last frame
  world.drain();
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int target = 0; target < kHarts; ++target) {
      for (uint64_t page : pages) world.probe(cluster, target, page);
    }
  }
  world.drain();
}

// Two initiators in different clusters ring overlapping requests in one cycle,
// twice in a row. The second request of each remaps a page of the first again,
// and the first also covers a page of its own. Every completion is followed by
// probes of every page on its targets, so a cluster that applied one origin's
// second request ahead of its first would return the first's old frame.
CHIP_TEST(chip_order) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(20000);
  world.start_traffic(0.2);

  for (int round = 0; round < 3; ++round) {
    const int first = static_cast<int>((env.options.seed + 3 * round) % kClusters);
    const int second = (first + 1 + round) % kClusters;
    const int shared_a = (second + 2) % kClusters == first ? (second + 3) % kClusters : (second + 2) % kClusters;
    int shared_b = (shared_a + 1) % kClusters;
    while (shared_b == first || shared_b == second) shared_b = (shared_b + 1) % kClusters;

    // The first initiator targets itself; both target the shared clusters and the other hart of the first
    model::TargetMask first_targets = world.every_hart(1u << first | 1u << shared_a | 1u << shared_b);
    model::TargetMask second_targets = world.every_hart(1u << second | 1u << shared_a | 1u << shared_b);
    model::set_target(second_targets, target_of(first, kHarts - 1));
    model::set_target(first_targets, target_of(second, 0));

    std::vector<uint64_t> pages;
    for (int index = 0; index < 4; ++index) pages.push_back(world.track(16 + 4 * round + index));
    for (int cluster = 0; cluster < kClusters; ++cluster) {
      for (int hart = 0; hart < kHarts; ++hart) {
        for (uint64_t page : pages) world.probe(cluster, hart, page);
      }
    }
    world.drain();
    world.start_traffic(0.2);

    // Request 1: both pages of each initiator
    std::map<uint64_t, int> first_pages, second_pages;
    for (int index = 0; index < 2; ++index) {
      first_pages[pages[index]] = world.remap(pages[index]);
      second_pages[pages[2 + index]] = world.remap(pages[2 + index]);
    }
    const int first_1 = world.ring(first, 0, first_targets,
                                   {ChipWorld::addr_action(pages[0]), ChipWorld::addr_action(pages[1])}, first_pages);
    const int second_1 = world.ring(second, 1 % kHarts, second_targets,
                                    {ChipWorld::addr_action(pages[2]), ChipWorld::addr_action(pages[3])},
                                    second_pages);
    world.wait_doorbell(first_1);
    world.wait_doorbell(second_1);
    if (world.requests[first_1].doorbell_cycle != world.requests[second_1].doorbell_cycle) {
      env.fail("the two doorbells were not rung in one cycle");
    }

    // Request 2: the first page of each again
    const int first_gen = world.remap(pages[0]);
    const int second_gen = world.remap(pages[2]);
    const int first_2 = world.ring(first, 0, first_targets, {ChipWorld::addr_action(pages[0])},
                                   {{pages[0], first_gen}});
    const int second_2 = world.ring(second, 1 % kHarts, second_targets, {ChipWorld::addr_action(pages[2])},
                                    {{pages[2], second_gen}});
    for (int index : {first_1, second_1, first_2, second_2}) probe_on_complete(world, index);
    world.wait_all();
    if (world.requests[first_2].doorbell_cycle != world.requests[second_2].doorbell_cycle) {
      env.fail("the two second doorbells were not rung in one cycle");
    }
  }
  world.drain();
}

// =============================================================================
// A cluster that does not answer
// =============================================================================

namespace {

// One cluster stops answering, with its receive link held or kept in reset.
// Its targets time out and are logged by the initiator, while requests among
// the other clusters, from the same initiator too, keep their latency. Once
// the cluster answers again it is served again. A held link then delivers
// the REQs late, and their ACKs are logged as late and free the trackers.
void blocked_cluster(ChipEnv& env, bool by_reset) {
  constexpr uint32_t kTimeout = 3000;
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(kTimeout);
  world.wait_links();
  world.start_traffic(0.2);

  const int blocked = static_cast<int>((env.options.seed * 5 + (by_reset ? 4 : 1)) % kClusters);
  const int initiator = (blocked + 3) % kClusters;
  const int other = (blocked + 6) % kClusters;
  const uint32_t others = 0xFF & ~(1u << blocked);
  std::vector<uint64_t> pages;
  for (int index = 0; index < 12; ++index) pages.push_back(world.track(index));

  // Latency among the other clusters before the block
  uint64_t normal = 0;
  for (int index = 0; index < 2; ++index) {
    const int cluster = index ? other : initiator;
    const int gen = world.remap(pages[index]);
    const int ring = world.ring(cluster, 0, world.every_hart(others), {ChipWorld::addr_action(pages[index])},
                                {{pages[index], gen}});
    world.wait_complete(ring);
    normal = std::max(normal, world.requests[ring].latency());
  }
  report_figure("chip_normal_latency", double(normal), "cycles");

  // Three requests toward the silent cluster: two take the trackers, the third waits
  if (by_reset) {
    world.stop_traffic(1u << blocked);
    env.reset_cluster(blocked, 0);
  } else {
    env.fabric().hold[blocked] = true;
  }
  std::vector<int> stuck;
  for (int index = 2; index < 5; ++index) {
    const int gen = world.remap(pages[index]);
    const model::TargetMask targets = index == 2 ? world.every_hart() : world.every_hart(1u << blocked);
    stuck.push_back(world.ring(initiator, index % kHarts, targets, {ChipWorld::addr_action(pages[index])},
                               {{pages[index], gen}}));
    Request& request = world.requests[stuck.back()];
    for (int hart = 0; hart < kHarts; ++hart) {
      request.allowed[target_of(blocked, hart)] = status_bit(model::ST_TIMEOUT);
    }
    probe_on_complete(world, stuck.back());
  }

  // Requests among the others, from both clusters, while the held ones wait
  uint64_t worst = 0;
  for (int index = 5; index < 11; ++index) {
    const int cluster = index % 2 ? other : initiator;
    const int gen = world.remap(pages[index]);
    const int ring = world.ring(cluster, index % kHarts, world.every_hart(others),
                                {ChipWorld::addr_action(pages[index])}, {{pages[index], gen}});
    probe_on_complete(world, ring);
    world.wait_complete(ring);
    worst = std::max(worst, world.requests[ring].latency());
  }
  report_figure("chip_latency_beside_blocked", double(worst), "cycles");
  if (worst > 2 * normal + 200) {
    env.fail(format("requests among the other clusters took up to %llu cycles beside the held cluster, %llu before",
                    (unsigned long long)worst, (unsigned long long)normal));
  }

  // Timeouts: within SD_TIMEOUT + 35 of dispatch, and one log entry each
  world.wait_all(3 * kTimeout);
  for (int index : stuck) {
    const Request& request = world.requests[index];
    if (request.latency() < kTimeout || request.latency() > kTimeout + 400) {
      env.fail(format("seq %d timed out %llu cycles after its doorbell, SD_TIMEOUT %u", request.seq,
                      (unsigned long long)request.latency(), kTimeout));
    }
  }
  const std::vector<uint64_t> log = world.read_errlog(initiator);
  for (int index : stuck) {
    const Request& request = world.requests[index];
    int found = 0;
    for (uint64_t entry : log) {
      if (int(entry >> 60) != kErrTimeout || (entry & 0xFFFF) != request.seq) continue;
      ++found;
      if (int(entry >> 56 & 0xF) != request.hart) env.fail(format("timeout entry 0x%016llx names the wrong hart",
                                                                  (unsigned long long)entry));
      if ((entry >> 24 & 0xFF) != (1u << blocked)) {
        env.fail(format("timeout entry 0x%016llx does not name cluster %d alone", (unsigned long long)entry, blocked));
      }
    }
    if (found != 1) env.fail(format("%d timeout entries for seq %d in cluster %d", found, request.seq, initiator));
  }
  for (uint64_t entry : log) {
    if (int(entry >> 60) != kErrTimeout) continue;
    bool known = false;
    for (int index : stuck) known = known || (entry & 0xFFFF) == world.requests[index].seq;
    if (!known) env.fail(format("timeout entry 0x%016llx for a request that completed", (unsigned long long)entry));
  }

  // Answering again: a held link delivers the REQs late, a reset cluster greets its peers
  if (by_reset) {
    env.release_cluster(blocked);
    world.wait_links(1u << blocked);
    world.start_traffic(0.2, 1u << blocked);
  } else {
    env.fabric().hold[blocked] = false;
    env.run(2000);

    // The two REQs sent were acknowledged after their requests timed out
    int late = 0;
    for (uint64_t entry : world.read_errlog(initiator)) {
      if (int(entry >> 60) != kErrLateAck) env.fail(format("log entry 0x%016llx after the release", (unsigned long long)entry));
      bool known = false;
      for (int index : stuck) known = known || (entry & 0xFFFF) == world.requests[index].seq;
      if (!known || (entry >> 17 & 7) != uint64_t(blocked) || (entry >> 20 & 3) != kLateTimedOut ||
          (entry >> 56 & 0xF) != 0) {
        env.fail(format("late ACK entry 0x%016llx does not name a timed-out request of cluster %d",
                        (unsigned long long)entry, blocked));
      }
      ++late;
    }
    if (late != 2) env.fail(format("%d late ACK entries, 2 expected", late));
  }

  for (int index = 11; index < 12; ++index) {
    const int gen = world.remap(pages[index]);
    const int ring = world.ring(initiator, 0, world.every_hart(), {ChipWorld::addr_action(pages[index])},
                                {{pages[index], gen}});
    probe_on_complete(world, ring);
    world.wait_complete(ring, 2 * kTimeout);
  }
  const int back = world.ring(blocked, 0, world.every_hart(), {ChipWorld::addr_action(pages[0])}, {});
  world.wait_complete(back, 2 * kTimeout);
  world.drain();
}

}  // namespace

CHIP_TEST(chip_blocked) { blocked_cluster(env, false); }

// A cluster kept in reset never answers HELLO and is never sent a REQ
CHIP_TEST(chip_blocked_reset) { blocked_cluster(env, true); }

// =============================================================================
// One cluster reset alone
// =============================================================================

// One cluster is reset while requests run both ways. The peers send their
// REQs again on its HELLO, so their requests complete with its targets done,
// even one whose first REQ the fabric dropped in the reset. In the first cycle
// after its reset ends, a translation and the first access of a doorbell are
// presented to it, and later requests to and from it complete too.
CHIP_TEST(chip_cluster_reset) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(8000);
  world.wait_links();

  const int reset = static_cast<int>((env.options.seed * 3 + 2) % kClusters);
  const int peer_a = (reset + 2) % kClusters;
  const int peer_b = (reset + 5) % kClusters;
  std::vector<uint64_t> pages;
  for (int index = 0; index < 8; ++index) pages.push_back(world.track(index));
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) {
      for (uint64_t page : pages) world.probe(cluster, hart, page);
    }
  }
  world.drain();
  world.start_traffic(0.2);

  // Requests in flight both ways. The REQ of the second peer is kept in the
  // fabric until the reset drops it, so that peer must send it again on HELLO.
  env.fabric().hold_pair[peer_b] = 1u << reset;
  std::vector<int> before;
  const int clusters[3] = {reset, peer_a, peer_b};
  for (int index = 0; index < 3; ++index) {
    const int gen = world.remap(pages[index]);
    before.push_back(world.ring(clusters[index], index % kHarts, world.every_hart(),
                                {ChipWorld::addr_action(pages[index])}, {{pages[index], gen}}));
    probe_on_complete(world, before.back());
  }
  for (int index : before) world.wait_doorbell(index);
  const size_t sent = env.fabric().sent.size();
  env.run_until([&] {
    for (size_t index = sent; index < env.fabric().sent.size(); ++index) {
      const Message& message = env.fabric().sent[index];
      if (message.type == kMsgReq && message.source == peer_b && message.dest == reset) return true;
    }
    return false;
  }, 2000, "REQ of the second peer taken by the fabric");
  env.run(env.random(0, 120));

  // The first cycle after the release: a translation and a doorbell
  const uint64_t first_va = world.static_pages[3] + 0x18;
  uint64_t live_cycle = 0;
  uint64_t first_accept = 0;
  uint64_t first_apb = 0;
  int after = -1;
  bool armed = true;
  env.cluster(reset).core(0, tb::kDtlb).on_response = [&](const tb::Accepted& record, const tb::XlateRsp&,
                                                          uint64_t) {
    if (record.req.va == first_va && !first_accept) first_accept = record.accept_cycle;
  };
  env.monitors.push_back([&] {
    tb::Env& node = env.cluster(reset);
    if (!armed || node.in_reset()) return;
    if (node.reset_release_cycles() == 1) {
      tb::XlateReq req;
      req.va = first_va;
      req.access = tb::kLoad;
      node.core(0, tb::kDtlb).push(req);
      const int gen = world.remap(pages[3]);
      node.apb().post(false, kRegId, 0, [&](const tb::ApbResult& result) { first_apb = result.cycle; });
      after = world.ring(reset, 1 % kHarts, world.every_hart(), {ChipWorld::addr_action(pages[3])},
                         {{pages[3], gen}});
      probe_on_complete(world, after);
    } else if (node.reset_release_cycles() == 0) {
      live_cycle = env.cycle();
      armed = false;
    }
  });
  world.stop_traffic(1u << reset);
  env.reset_cluster(reset, 16);
  env.fabric().hold_pair[peer_b] = 0;

  // A peer's request while the cluster comes back
  const int gen = world.remap(pages[4]);
  const int during = world.ring(peer_a, 0, world.every_hart(), {ChipWorld::addr_action(pages[4])}, {{pages[4], gen}});
  probe_on_complete(world, during);
  env.run_until([&] { return !armed; }, 200, "release of the reset cluster");
  world.start_traffic(0.2, 1u << reset);

  world.wait_all();

  // The ID read has its setup phase in the first live cycle and one wait state
  if (first_apb == 0 || first_apb > live_cycle + 2) {
    env.fail(format("first APB access after the reset ended at cycle %llu, reset over at %llu",
                    (unsigned long long)first_apb, (unsigned long long)live_cycle));
  }
  world.drain();
  if (first_accept != live_cycle) {
    env.fail(format("translation presented in the first cycle after the reset (%llu) accepted at %llu",
                    (unsigned long long)live_cycle, (unsigned long long)first_accept));
  }
  if (!world.requests[after].accepted) env.fail("doorbell after the reset refused");

  // Later requests to and from the cluster: every target done
  world.wait_links(1u << reset);
  world.start_traffic(0.2);
  std::vector<int> later;
  const int from[2] = {reset, peer_b};
  for (int index = 0; index < 2; ++index) {
    const int next = world.remap(pages[5 + index]);
    later.push_back(world.ring(from[index], 0, world.every_hart(), {ChipWorld::addr_action(pages[5 + index])},
                               {{pages[5 + index], next}}));
    probe_on_complete(world, later.back());
  }
  world.wait_all();
  world.drain();
}

// A cluster leaves reset and fills a translation while its HELLO is held in
// the fabric. A peer then remaps the page and rings a request that reaches the
// cluster before the HELLO reaches the peer. The cluster must apply it, and
// once the completion is written no hart of the cluster may return the old
// frame.
CHIP_TEST(chip_reset_race) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(8000);
  world.wait_links();

  const int reset = static_cast<int>((env.options.seed * 5 + 3) % kClusters);
  const int peer = (reset + 4) % kClusters;
  const uint64_t page = world.track(0);
  world.start_traffic(0.2);

  world.stop_traffic(1u << reset);
  env.fabric().hold_tx[reset] = true;
  env.reset_cluster(reset, 16);
  env.run_until([&] { return env.live(reset); }, 200, "release of the reset cluster");
  world.start_traffic(0.2, 1u << reset);

  // The cluster fills the page after its reset
  for (int hart = 0; hart < kHarts; ++hart) world.probe(reset, hart, page);
  env.run_until([&] {
    for (int hart = 0; hart < kHarts; ++hart) {
      if (env.cluster(reset).core(hart, tb::kDtlb).queued()) return false;
    }
    return true;
  }, 2000, "probes presented");
  env.run(400);

  // The peer's request reaches the cluster while its HELLO waits
  const int gen = world.remap(page);
  const int ring = world.ring(peer, 0, world.every_hart(), {ChipWorld::addr_action(page)}, {{page, gen}});
  probe_on_complete(world, ring);
  const size_t seen = env.fabric().delivered.size();
  env.run_until([&] {
    for (size_t index = seen; index < env.fabric().delivered.size(); ++index) {
      const Message& message = env.fabric().delivered[index];
      if (message.type == kMsgReq && message.source == peer && message.dest == reset) return true;
    }
    return false;
  }, 2000, "REQ delivered to the reset cluster");
  env.run(200);
  env.fabric().hold_tx[reset] = false;

  world.wait_all();
  world.drain();
  for (int hart = 0; hart < kHarts; ++hart) world.probe(reset, hart, page);
  world.drain();
}

// =============================================================================
// Random requests
// =============================================================================

// Requests from random harts to random target sets, with 1 to 8 actions, many
// in flight at once, over a fabric of random speed. Each remaps one tracked
// page, and every completion is followed by probes.
CHIP_TEST(chip_random) {
  ChipWorld& world = ChipWorld::create(env);
  env.fabric().cfg.deliver_rate = 0.3 + 0.1 * double(env.random(0, 7));
  env.fabric().cfg.transit_max = static_cast<int>(env.random(4, 30));
  world.start();
  world.set_timeout(8000);
  std::vector<uint64_t> pages;
  for (int index = 0; index < 12; ++index) pages.push_back(world.track(index));
  world.start_traffic(0.2);

  for (int count = 0; count < 40; ++count) {
    const int cluster = static_cast<int>(env.random(0, kClusters - 1));
    const int hart = static_cast<int>(env.random(0, kHarts - 1));
    model::TargetMask targets{};
    for (int target_cluster = 0; target_cluster < kClusters; ++target_cluster) {
      if (!env.chance(0.5)) continue;
      for (int target = 0; target < kHarts; ++target) {
        if (env.chance(0.7)) model::set_target(targets, target_of(target_cluster, target));
      }
    }
    const uint64_t page = pages[env.random(0, pages.size() - 1)];
    const int gen = world.remap(page);
    std::vector<model::Action> actions;
    const int extra = static_cast<int>(env.random(0, 7));
    for (int index = 0; index < extra; ++index) {
      actions.push_back(ChipWorld::addr_action(world.static_pages[env.random(0, world.static_pages.size() - 1)]));
    }
    actions.insert(actions.begin() + env.random(0, actions.size()), ChipWorld::addr_action(page));
    probe_on_complete(world, world.ring(cluster, hart, targets, actions, {{page, gen}}));
    env.run(env.random(0, 60));
  }
  world.wait_all(12000);
  world.drain();
}

// Two clusters reset with overlapping reset periods, so the HELLO of the first
// is dropped by the second while it is in reset. The first greets again when
// the second's HELLO arrives, and requests among all clusters then complete.
CHIP_TEST(chip_double_reset) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(8000);
  world.wait_links();

  const int first = static_cast<int>((env.options.seed * 3 + 1) % kClusters);
  const int second = (first + 1 + static_cast<int>(env.options.seed % 6)) % kClusters;
  std::vector<uint64_t> pages;
  for (int index = 0; index < 6; ++index) pages.push_back(world.track(index));
  world.start_traffic(0.2);

  // A request from a third cluster in flight across both resets
  const int third = (second + 1) % kClusters == first ? (second + 2) % kClusters : (second + 1) % kClusters;
  int gen = world.remap(pages[0]);
  probe_on_complete(world, world.ring(third, 0, world.every_hart(), {ChipWorld::addr_action(pages[0])},
                                      {{pages[0], gen}}));
  env.run(env.random(20, 80));

  world.stop_traffic(1u << first | 1u << second);
  env.reset_cluster(first, 16);
  env.run(10);
  env.reset_cluster(second, 60);
  env.run_until([&] { return env.live(first) && env.live(second); }, 200, "release of both clusters");
  world.start_traffic(0.2, 1u << first | 1u << second);
  world.wait_links(1u << first | 1u << second);

  // Requests to and from both
  const int from[3] = {first, second, third};
  for (int index = 0; index < 3; ++index) {
    gen = world.remap(pages[1 + index]);
    probe_on_complete(world, world.ring(from[index], 1 % kHarts, world.every_hart(),
                                        {ChipWorld::addr_action(pages[1 + index])}, {{pages[1 + index], gen}}));
  }
  world.wait_all();
  world.drain();
}

// =============================================================================
// Messages a receiver must drop
// =============================================================================

namespace {

uint64_t head_flit(int type, int source, int dest) {
  return uint64_t(type) | uint64_t(source) << 4 | uint64_t(dest) << 7;
}

uint64_t req_head(int source, int dest, int tracker, int seq, int count, uint32_t harts) {
  return head_flit(kMsgReq, source, dest) | uint64_t(tracker) << 10 | uint64_t(seq) << 11 |
         uint64_t(count) << 27 | uint64_t(harts) << 35;
}

// Head, then the action's two halves; tail on the last flit given
std::vector<Flit> req_flits(uint64_t head, const model::Action& action, int flits) {
  uint8_t bytes[16];
  model::encode_action(action, bytes);
  uint64_t words[2] = {0, 0};
  for (int index = 0; index < 16; ++index) words[index / 8] |= uint64_t(bytes[index]) << (8 * (index % 8));
  std::vector<Flit> out;
  for (int index = 0; index < flits; ++index) {
    Flit flit;
    flit.data = index == 0 ? head : words[(index - 1) % 2];
    flit.head = index == 0;
    flit.tail = index == flits - 1;
    out.push_back(flit);
  }
  return out;
}

}  // namespace

// Made-up messages reach one cluster in the name of a peer. A well-formed REQ
// is applied and acknowledged, and the peer, which holds no tracker for it,
// logs the ACK as late. Every malformed message is dropped without an ACK: the
// wrong destination or source, an unknown type, the wrong VC, a tail early or
// late, an action count of 0, and a message cut by the next head, whose new
// message is taken.
CHIP_TEST(chip_bad_messages) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(8000);
  world.wait_links();
  world.start_traffic(0.2);

  const int dest = static_cast<int>((env.options.seed * 3 + 5) % kClusters);
  const int peer = (dest + 1 + static_cast<int>(env.options.seed % 7)) % kClusters;
  const int other = (peer + 1) % kClusters == dest ? (peer + 2) % kClusters : (peer + 1) % kClusters;
  const uint32_t harts = (1u << kHarts) - 1;
  const model::Action action = ChipWorld::addr_action(world.static_pages[2]);

  auto acks_for = [&](int seq) {
    int count = 0;
    for (const Message& message : env.fabric().sent) {
      const uint64_t head = message.flits[0];
      if (message.type == kMsgAck && message.source == dest && message.dest == peer && int(head >> 11 & 0xFFFF) == seq) {
        for (int hart = 0; hart < 16; ++hart) {
          const uint64_t status = head >> (27 + 2 * hart) & 3;
          if (status != (hart < kHarts ? model::ST_DONE : model::ST_NONE)) {
            env.fail(format("ACK 0x%016llx gives hart %d status %llu", (unsigned long long)head, hart,
                            (unsigned long long)status));
          }
        }
        ++count;
      }
    }
    return count;
  };

  // A well-formed REQ
  constexpr int kGood = 0x4321;
  env.fabric().inject(dest, kVcReq, req_flits(req_head(peer, dest, 1, kGood, 1, harts), action, 3));
  env.run_until([&] { return acks_for(kGood) > 0; }, 2000, "ACK of the made-up REQ");

  // Malformed ones, then a cut message followed by a good REQ
  constexpr int kBad = 0x5000;
  constexpr int kAfterCut = 0x6000;
  const std::vector<std::pair<int, std::vector<Flit>>> bad = {
      {kVcReq, req_flits(req_head(peer, other, 0, kBad + 0, 1, harts), action, 3)},
      {kVcReq, req_flits(req_head(dest, dest, 0, kBad + 1, 1, harts), action, 3)},
      {kVcReq, req_flits(req_head(peer, dest, 0, kBad + 2, 1, harts) & ~uint64_t(0xF) | 7, action, 1)},
      {kVcAck, req_flits(req_head(peer, dest, 0, kBad + 3, 1, harts), action, 3)},
      {kVcReq, req_flits(req_head(peer, dest, 0, kBad + 4, 1, harts), action, 2)},
      {kVcReq, req_flits(req_head(peer, dest, 0, kBad + 5, 1, harts), action, 4)},
      {kVcReq, req_flits(req_head(peer, dest, 0, kBad + 6, 0, harts), action, 1)},
  };
  for (const auto& message : bad) {
    env.fabric().inject(dest, message.first, message.second);
    env.run(env.random(5, 40));
  }
  std::vector<Flit> cut = req_flits(req_head(peer, dest, 0, kBad + 7, 1, harts), action, 3);
  cut.pop_back();
  for (const Flit& flit : req_flits(req_head(peer, dest, 0, kAfterCut, 1, harts), action, 3)) cut.push_back(flit);
  env.fabric().inject(dest, kVcReq, cut);
  env.run_until([&] { return acks_for(kAfterCut) > 0; }, 2000, "ACK of the REQ after the cut message");
  env.run(1000);

  for (int index = 0; index < 8; ++index) {
    if (acks_for(kBad + index)) env.fail(format("malformed message %d was acknowledged", index));
  }
  if (acks_for(kGood) != 1 || acks_for(kAfterCut) != 1) env.fail("a made-up REQ was acknowledged twice");

  // The peer logs both ACKs as late: no tracker held
  int late = 0;
  for (uint64_t entry : world.read_errlog(peer)) {
    const int seq = static_cast<int>(entry & 0xFFFF);
    if (int(entry >> 60) != kErrLateAck || (seq != kGood && seq != kAfterCut) || (entry >> 17 & 7) != uint64_t(dest) ||
        (entry >> 20 & 3) != kLateNoTracker) {
      env.fail(format("cluster %d log entry 0x%016llx", peer, (unsigned long long)entry));
    }
    ++late;
  }
  if (late != 2) env.fail(format("%d late ACK entries in cluster %d, 2 expected", late, peer));

  // The clusters still serve requests
  std::vector<uint64_t> pages = {world.track(0), world.track(1)};
  const int from[2] = {dest, peer};
  for (int index = 0; index < 2; ++index) {
    const int gen = world.remap(pages[index]);
    probe_on_complete(world, world.ring(from[index], 0, world.every_hart(), {ChipWorld::addr_action(pages[index])},
                                        {{pages[index], gen}}));
  }
  world.wait_all();
  world.drain();
}

// =============================================================================
// Offline harts in another cluster
// =============================================================================

// A hart taken offline in one cluster is reported skipped in the ACK of a
// request from another cluster, and counted done again once it is back.
CHIP_TEST(chip_offline) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(8000);
  world.wait_links();

  const int cluster = static_cast<int>((env.options.seed * 3 + 6) % kClusters);
  const int initiator = (cluster + 1 + static_cast<int>(env.options.seed % 7)) % kClusters;
  const int offline = kHarts - 1;
  const uint32_t every = (1u << kHarts) - 1;
  std::vector<uint64_t> pages = {world.track(0), world.track(1)};
  world.drain();

  if (world.apb_write(cluster, kRegOnline, every & ~(1u << offline)).error) env.fail("ONLINE write refused");
  world.start_traffic(0.2, 0xFF & ~(1u << cluster));
  int gen = world.remap(pages[0]);
  const int skipped = world.ring(initiator, 0, world.every_hart(), {ChipWorld::addr_action(pages[0])},
                                 {{pages[0], gen}});
  world.requests[skipped].allowed[target_of(cluster, offline)] = status_bit(model::ST_SKIPPED);
  world.wait_complete(skipped);

  if (world.apb_write(cluster, kRegOnline, every).error) env.fail("ONLINE write refused");
  env.run(200);
  world.start_traffic(0.2);
  gen = world.remap(pages[1]);
  const int done = world.ring(initiator, 0, world.every_hart(), {ChipWorld::addr_action(pages[1])},
                              {{pages[1], gen}});
  probe_on_complete(world, done);
  world.wait_complete(done);
  world.drain();
  for (int hart = 0; hart < kHarts; ++hart) {
    for (uint64_t page : pages) world.probe(cluster, hart, page);
  }
  world.drain();
}

// =============================================================================
// Every action kind over the links
// =============================================================================

namespace {

model::Action make_action(model::SdKind kind, bool scope_vs, uint16_t asid, uint16_t vmid, uint64_t address,
                          unsigned pages, bool every = false, bool use_asid = false) {
  model::Action action;
  action.kind = static_cast<uint8_t>(kind);
  action.scope_vs = scope_vs;
  action.use_asid = use_asid;
  action.every = every;
  action.pages = static_cast<uint16_t>(pages);
  action.asid = asid;
  action.vmid = vmid;
  action.address = address;
  return action;
}

model::Action malformed_kind(int kind) {
  model::Action action;
  action.kind = static_cast<uint8_t>(kind);
  action.pages = 1;
  action.address = kStaticVa;
  return action;
}

// One action of a random kind, malformed ones included, about a page
model::Action random_action(ChipEnv& env, ChipWorld& world, uint64_t page) {
  const uint16_t asid = env.chance(0.7) ? world.asid : static_cast<uint16_t>(env.random(2, 0xFFFF));
  const uint16_t vmid = static_cast<uint16_t>(env.random(0, 0x3FFF));
  const bool scope_vs = env.chance(0.2);
  switch (env.random(0, 15)) {
    case 0: case 1: case 2: case 3: case 4:
      return make_action(model::SdKind::Addr, scope_vs, asid, vmid, page - (env.random(0, 2) << 12),
                         static_cast<unsigned>(env.random(1, 4)), false, env.chance(0.4));
    case 5: case 6:
      return make_action(model::SdKind::Asid, scope_vs, asid, vmid, 0, 0);
    case 7: case 8:
      return make_action(model::SdKind::Gpa, false, asid, vmid, env.random(0, 1ull << 40),
                         static_cast<unsigned>(env.random(1, 512)), env.chance(0.3));
    case 9:
      return make_action(model::SdKind::Vmid, false, asid, vmid, 0, 0);
    case 10: case 11:
      return make_action(model::SdKind::All, scope_vs, asid, vmid, 0, 0, env.chance(0.3));
    case 12:
      return malformed_kind(static_cast<int>(env.random(5, 7)));
    case 13:
      return make_action(model::SdKind::Addr, false, asid, vmid, page, 0);
    case 14:
      return make_action(model::SdKind::Gpa, false, asid, vmid, page, static_cast<unsigned>(env.random(513, 1023)));
    default:
      return ChipWorld::addr_action(page);
  }
}

// Targets across the chip, each cluster with even chance, each of its harts more often
model::TargetMask random_targets(ChipEnv& env) {
  model::TargetMask targets{};
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (!env.chance(0.6)) continue;
    for (int hart = 0; hart < kHarts; ++hart) {
      if (env.chance(0.7)) model::set_target(targets, target_of(cluster, hart));
    }
  }
  return targets;
}

// A request of 1 to 4 random actions about one tracked page, which is remapped
// when the actions cover it, and probed on every target at completion
int ring_random(ChipEnv& env, ChipWorld& world, int cluster, const std::vector<uint64_t>& pages) {
  const uint64_t page = pages[env.random(0, pages.size() - 1)];
  std::vector<model::Action> actions;
  const int count = static_cast<int>(env.random(1, 4));
  bool covered = false;
  for (int index = 0; index < count; ++index) {
    actions.push_back(random_action(env, world, page));
    covered = covered || world.covers(actions.back(), page);
  }
  std::map<uint64_t, int> remapped;
  if (covered) remapped[page] = world.remap(page);
  const int index = world.ring(cluster, static_cast<int>(env.random(0, kHarts - 1)), random_targets(env), actions,
                               remapped);
  probe_on_complete(world, index);
  return index;
}

// Requests rung at random from every live cluster, until stopped
struct RequestStream {
  ChipEnv& env;
  ChipWorld& world;
  std::vector<uint64_t> pages;
  double rate = 0.01;
  bool on = false;
  uint32_t quiet = 0;           // clusters that ring nothing
  int rung = 0;

  RequestStream(ChipEnv& environment, ChipWorld& chip_world, int page_count) : env(environment), world(chip_world) {
    for (int index = 0; index < page_count; ++index) pages.push_back(world.track(index));
    env.monitors.push_back([this] {
      if (!on || !env.chance(rate)) return;
      const int cluster = static_cast<int>(env.random(0, kClusters - 1));
      if (!env.live(cluster) || (quiet >> cluster & 1)) return;
      ring_random(env, world, cluster, pages);
      ++rung;
    });
  }

  // Every tracked page on every hart, after every request has completed
  void probe_all() {
    world.drain();
    for (int cluster = 0; cluster < kClusters; ++cluster) {
      for (int hart = 0; hart < kHarts; ++hart) {
        for (uint64_t page : pages) world.probe(cluster, hart, page);
      }
    }
    world.drain();
  }
};

}  // namespace

// Each action kind, the malformed forms and a mix of eight kinds, from
// changing initiators to every hart of the chip. Every REQ must carry the
// actions as the initiator executes them (a malformed action as ALL with
// every set), every completion is flagged as the build requires, and a page
// that an action covers is probed on every target at completion.
CHIP_TEST(chip_action_kinds) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.set_timeout(20000);
  world.wait_links();
  std::vector<uint64_t> pages;
  for (int index = 0; index < 16; ++index) pages.push_back(world.track(index));
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) {
      for (uint64_t page : pages) world.probe(cluster, hart, page);
    }
  }
  world.drain();
  world.start_traffic(0.2);

  const uint16_t asid = world.asid;
  std::vector<std::vector<model::Action>> payloads;
  auto page = [&](int index) { return pages[index % pages.size()]; };
  payloads.push_back({ChipWorld::addr_action(page(0))});
  payloads.push_back({make_action(model::SdKind::Addr, false, asid, 0, page(1) - 0x1000, 3, false, true)});
  payloads.push_back({make_action(model::SdKind::Addr, false, asid + 1, 0, page(2), 1, false, true)});
  payloads.push_back({make_action(model::SdKind::Addr, true, asid, 5, page(3), 2)});
  payloads.push_back({make_action(model::SdKind::Asid, false, asid, 0, 0, 0)});
  payloads.push_back({make_action(model::SdKind::Asid, true, asid, 3, 0, 0)});
  payloads.push_back({make_action(model::SdKind::Gpa, false, 0, 2, 0x1234'5000, 4)});
  payloads.push_back({make_action(model::SdKind::Gpa, false, 0, 0, 0x8000'0000, 512, true)});
  payloads.push_back({make_action(model::SdKind::Vmid, false, 0, 7, 0, 0)});
  payloads.push_back({make_action(model::SdKind::All, false, 0, 0, 0, 0)});
  payloads.push_back({make_action(model::SdKind::All, true, 0, 9, 0, 0)});
  payloads.push_back({make_action(model::SdKind::All, false, 0, 0, 0, 0, true)});
  payloads.push_back({malformed_kind(5)});
  payloads.push_back({malformed_kind(7)});
  payloads.push_back({make_action(model::SdKind::Addr, false, asid, 0, page(4), 0)});
  payloads.push_back({make_action(model::SdKind::Gpa, false, 0, 1, page(5), 513)});
  payloads.push_back({ChipWorld::addr_action(page(6)), make_action(model::SdKind::Asid, true, asid, 3, 0, 0),
                      make_action(model::SdKind::Gpa, false, 0, 2, 0x4000, 1), make_action(model::SdKind::Vmid, false, 0, 2, 0, 0),
                      malformed_kind(6), make_action(model::SdKind::All, true, 0, 4, 0, 0),
                      make_action(model::SdKind::Addr, false, asid, 0, page(7), 1, false, true),
                      make_action(model::SdKind::Asid, false, asid + 1, 0, 0, 0)});

  const uint64_t checked_before = world.reqs_checked;
  const int first = static_cast<int>(env.options.seed % kClusters);
  for (size_t index = 0; index < payloads.size(); ++index) {
    const int cluster = static_cast<int>((first + index) % kClusters);
    std::map<uint64_t, int> remapped;
    for (int slot = 0; slot < int(pages.size()); ++slot) {
      bool covered = false;
      for (const model::Action& action : payloads[index]) covered = covered || world.covers(action, pages[slot]);
      if (covered) remapped[pages[slot]] = world.remap(pages[slot]);
    }
    probe_on_complete(world, world.ring(cluster, static_cast<int>(index % kHarts), world.every_hart(),
                                        payloads[index], remapped));
    env.run(env.random(0, 150));
  }
  world.wait_all();
  world.stop_traffic();

  // Seven REQs per request, each checked against its payload
  if (world.reqs_checked - checked_before != 7 * payloads.size()) {
    env.fail(format("%llu REQs checked, %zu expected", (unsigned long long)(world.reqs_checked - checked_before),
                    7 * payloads.size()));
  }
  world.drain();
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) {
      for (uint64_t tracked : pages) world.probe(cluster, hart, tracked);
    }
  }
  world.drain();
}

// =============================================================================
// Guest translations
// =============================================================================

namespace {

constexpr int kGuestPages = 12;
constexpr int kHostPages  = 4;

// Guest and host tracked pages, held by every hart, with traffic to them
std::vector<uint64_t> start_guest_scene(ChipEnv& env, ChipWorld& world) {
  world.start();
  world.start_guest();
  world.set_timeout(20000);
  world.wait_links();
  std::vector<uint64_t> pages;
  for (int index = 0; index < kGuestPages; ++index) pages.push_back(world.track_guest(index));
  for (int index = 0; index < kHostPages; ++index) pages.push_back(world.track(index));
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) {
      for (uint64_t page : pages) world.probe(cluster, hart, page);
    }
  }
  world.drain();
  world.traffic_tracked = pages;
  world.start_traffic(0.2);
  return pages;
}

// Remaps every page that an action of the payload covers, before the doorbell
std::map<uint64_t, int> remap_covered(ChipWorld& world, const std::vector<uint64_t>& pages,
                                      const std::vector<model::Action>& actions) {
  std::map<uint64_t, int> remapped;
  for (uint64_t page : pages) {
    bool covered = false;
    for (const model::Action& action : actions) covered = covered || world.covers(action, page);
    if (covered) remapped[page] = world.remap(page);
  }
  return remapped;
}

// One guest-scope action about a guest page, with the guest's VMID and ASID most of the time
model::Action random_guest_action(ChipEnv& env, ChipWorld& world, uint64_t page) {
  const uint16_t vmid = env.chance(0.8) ? world.vmid : static_cast<uint16_t>(env.random(0, 0x3FFF));
  const uint16_t asid = env.chance(0.8) ? world.guest_asid : static_cast<uint16_t>(env.random(0, 0xFFFF));
  const uint64_t gpa = world.gpa_of(page);
  switch (env.random(0, 9)) {
    case 0: case 1: case 2:
      return make_action(model::SdKind::Addr, true, asid, vmid, page_va(page) - (env.random(0, 2) << 12),
                         static_cast<unsigned>(env.random(1, 4)), false, env.chance(0.4));
    case 3:
      return make_action(model::SdKind::Asid, true, asid, vmid, 0, 0);
    case 4: case 5: case 6:
      return make_action(model::SdKind::Gpa, false, asid, vmid, gpa - (env.random(0, 2) << 12),
                         static_cast<unsigned>(env.random(1, 4)), env.chance(0.3));
    case 7:
      return make_action(model::SdKind::Vmid, false, asid, vmid, 0, 0);
    case 8:
      return make_action(model::SdKind::All, true, asid, vmid, 0, 0);
    default:
      return make_action(model::SdKind::All, false, asid, vmid, 0, 0, env.chance(0.3));
  }
}

}  // namespace

// Every guest-scope action kind over the links, with guest traffic on every
// hart of the chip. Each request remaps the guest and host pages that its
// actions cover, at the VS stage or the G stage, and every tracked page is
// probed on every target at completion, so a V=1 translation that survives a
// covering action fails the probe. Actions of another VMID or ASID cover
// nothing of the guest's. The directed requests run one at a time and are
// probed before the next, and a second phase rings random guest actions from
// random harts to random targets, many in flight.
CHIP_TEST(chip_guest_kinds) {
  ChipWorld& world = ChipWorld::create(env);
  const std::vector<uint64_t> pages = start_guest_scene(env, world);
  const uint16_t vmid = world.vmid;
  const uint16_t asid = world.guest_asid;
  auto page = [&](int index) { return pages[index % kGuestPages]; };
  auto gpa = [&](int index) { return world.gpa_of(page(index)); };
  auto va = [&](int index) { return page_va(page(index)); };

  // Built at the doorbell, because a VS-stage remap moves a page's guest physical page
  using Payload = std::function<std::vector<model::Action>()>;
  std::vector<Payload> payloads = {
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Addr, true, 0, vmid, va(0), 1)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Addr, true, asid, vmid, va(1) - 0x1000, 3, false, true)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Addr, true, asid + 1, vmid, va(2), 1, false, true)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Addr, true, 0, vmid + 1, va(3), 1)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Addr, false, world.asid, 0, va(4), 1)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Asid, true, asid, vmid, 0, 0)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Asid, true, asid + 1, vmid, 0, 0)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Gpa, false, 0, vmid, gpa(5), 1)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Gpa, false, 0, vmid + 3, gpa(6) - 0x2000, 4, true)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Gpa, false, 0, vmid + 3, gpa(7), 1)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Gpa, false, 0, vmid, gpa(8), 512)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Vmid, false, 0, vmid, 0, 0)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Vmid, false, 0, vmid + 1, 0, 0)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::All, true, 0, vmid, 0, 0)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::All, true, 0, vmid + 2, 0, 0)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::All, false, 0, 0, 0, 0)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::All, false, 0, 0, 0, 0, true)}; },
      [&] { return std::vector<model::Action>{make_action(model::SdKind::Gpa, false, 0, vmid, gpa(9), 513)}; },
      [&] {
        return std::vector<model::Action>{make_action(model::SdKind::Addr, true, asid, vmid, va(10), 1, false, true),
                                          make_action(model::SdKind::Gpa, false, 0, vmid, gpa(11), 1),
                                          make_action(model::SdKind::Asid, false, world.asid, 0, 0, 0),
                                          make_action(model::SdKind::Vmid, false, 0, vmid + 1, 0, 0),
                                          make_action(model::SdKind::Addr, false, world.asid, 0, pages[kGuestPages], 1)};
      },
  };

  // Directed kinds, from changing initiators to every hart of the chip
  const uint64_t checked_before = world.reqs_checked;
  int guest_remaps = 0;
  const int first = static_cast<int>(env.options.seed % kClusters);
  for (size_t index = 0; index < payloads.size(); ++index) {
    const int cluster = static_cast<int>((first + index) % kClusters);
    const std::vector<model::Action> actions = payloads[index]();
    const std::map<uint64_t, int> remapped = remap_covered(world, pages, actions);
    for (const auto& entry : remapped) guest_remaps += is_guest(entry.first);
    const int request = world.ring(cluster, static_cast<int>(index % kHarts), world.every_hart(), actions, remapped);
    probe_on_complete(world, request);

    // One kind at a time, so that no later request removes what this one left behind
    world.wait_complete(request);
    env.run(300);
  }
  if (world.reqs_checked - checked_before != 7 * payloads.size()) {
    env.fail(format("%llu REQs checked, %zu expected", (unsigned long long)(world.reqs_checked - checked_before),
                    7 * payloads.size()));
  }

  // Random guest actions, many in flight
  for (int round = 0; round < 24; ++round) {
    const int cluster = static_cast<int>(env.random(0, kClusters - 1));
    const uint64_t target_page = page(static_cast<int>(env.random(0, kGuestPages - 1)));
    std::vector<model::Action> actions;
    const int count = static_cast<int>(env.random(1, 3));
    for (int index = 0; index < count; ++index) actions.push_back(random_guest_action(env, world, target_page));
    const std::map<uint64_t, int> remapped = remap_covered(world, pages, actions);
    for (const auto& entry : remapped) guest_remaps += is_guest(entry.first);
    probe_on_complete(world, world.ring(cluster, static_cast<int>(env.random(0, kHarts - 1)), random_targets(env),
                                        actions, remapped));
    env.run(env.random(0, 120));
  }
  world.wait_all();
  world.stop_traffic();

  // Every tracked page on every hart
  world.drain();
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) {
      for (uint64_t tracked : pages) world.probe(cluster, hart, tracked);
    }
  }
  world.drain();
  env.note(format("%llu responses checked, %llu of them V=1, %llu on tracked pages, %llu of them V=1, %d guest "
                  "page remaps", (unsigned long long)world.responses_checked, (unsigned long long)world.guest_checked,
                  (unsigned long long)world.probes_answered, (unsigned long long)world.guest_tracked_checked,
                  guest_remaps));
  if (world.guest_tracked_checked == 0 || guest_remaps == 0) env.fail("no guest page remapped and probed");
}

// =============================================================================
// Resets under a stream of requests
// =============================================================================

namespace {

constexpr uint32_t kStreamTimeout = 20000;

RequestStream& start_stream(ChipEnv& env, ChipWorld& world) {
  world.start();
  world.set_timeout(kStreamTimeout);
  world.wait_links();
  auto stream = std::make_shared<RequestStream>(env, world, 12);
  env.final_checks.insert(env.final_checks.begin(), [stream] { stream->on = false; });
  world.start_traffic(0.2);
  stream->rate = 0.012;
  stream->on = true;
  return *stream;
}

// Requests of every live cluster complete with every target done, then every
// page is probed everywhere
void end_stream(ChipEnv& env, ChipWorld& world, RequestStream& stream, uint32_t reset_clusters) {
  env.run(env.random(200, 500));

  // The stream rings at random, so a short run is topped up to ten requests
  env.run_until([&] { return stream.rung >= 10; }, 5000, "ten requests rung");
  stream.on = false;
  world.start_traffic(0.2);
  world.wait_links(reset_clusters);
  world.wait_all();
  world.stop_traffic();
  stream.probe_all();

  // Later requests to and from the reset clusters
  std::vector<int> later;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (reset_clusters >> cluster & 1) later.push_back(ring_random(env, world, cluster, stream.pages));
  }
  later.push_back(ring_random(env, world, static_cast<int>((env.options.seed + 1) % kClusters), stream.pages));
  world.wait_all();
  stream.probe_all();
  if (stream.rung < 10) env.fail(format("only %d requests rung", stream.rung));
}

}  // namespace

// One cluster reset while requests run from every cluster, with every action
// kind. Requests of the other clusters complete with its targets done.
CHIP_TEST(chip_reset_stream) {
  ChipWorld& world = ChipWorld::create(env);
  RequestStream& stream = start_stream(env, world);
  const int victim = static_cast<int>((env.options.seed * 5 + 1) % kClusters);
  env.run(env.random(300, 1200));
  world.stop_traffic(1u << victim);
  env.reset_cluster(victim, static_cast<int>(env.random(1, 40)));
  env.run_until([&] { return env.live(victim); }, 200, "release of the reset cluster");
  world.start_traffic(0.2, 1u << victim);
  env.run(env.random(300, 1000));
  end_stream(env, world, stream, 1u << victim);
}

// One cluster reset twice in a row. After the first reset its HELLO is kept
// in the fabric toward some peers while the others answer, and the cluster
// rings a request to the whole chip that reaches the answering peers. The
// second reset comes before the held HELLOs are delivered, so those peers
// handle the HELLOs of both lives, and the answering peers hold REQs of the
// first life. The request of the second life that takes the same tracker and
// sequence number remaps a page that every hart holds, so its completion from
// an ACK of the first life would leave the old frame to the probes.
CHIP_TEST(chip_reset_twice) {
  ChipWorld& world = ChipWorld::create(env);
  RequestStream& stream = start_stream(env, world);
  const int victim = static_cast<int>((env.options.seed * 3 + 2) % kClusters);
  uint32_t held = 0;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (cluster != victim && env.chance(0.5)) held |= 1u << cluster;
  }
  if (!held) held = 1u << ((victim + 4) % kClusters);
  const uint32_t answering = 0xFF & ~held & ~(1u << victim);

  const uint64_t page = world.track(40);
  stream.quiet = 1u << victim;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) world.probe(cluster, hart, page);
  }
  env.run(env.random(300, 1200));

  // First reset; the HELLOs toward the held peers stay in the fabric
  world.stop_traffic(1u << victim);
  env.fabric().hold_pair[victim] = held;
  env.reset_cluster(victim, static_cast<int>(env.random(1, 30)));
  env.run_until([&] { return env.live(victim); }, 200, "first release");
  world.start_traffic(0.2, 1u << victim);

  // The first life's request reaches the answering peers
  env.run_until([&] {
    uint32_t answered = 0;
    for (const Message& message : env.fabric().delivered) {
      if (message.type == kMsgHelloAck && message.dest == victim && message.cycle >= env.reset_cycle(victim) &&
          int(message.flits[0] >> 11 & 0xF) == env.fabric().generation(victim)) {
        answered |= 1u << message.source;
      }
    }
    return (answered & answering) == answering;
  }, 4000, "HELLO_ACK of every answering peer");
  int gen = world.remap(page);
  world.ring(victim, 0, world.every_hart(), {ChipWorld::addr_action(page)}, {{page, gen}});
  const size_t sent = env.fabric().sent.size();
  env.run_until([&] {
    for (size_t index = sent; index < env.fabric().sent.size(); ++index) {
      const Message& message = env.fabric().sent[index];
      if (message.type == kMsgReq && message.source == victim) return true;
    }
    return false;
  }, 2000, "REQ of the first life");
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (!(answering >> cluster & 1)) continue;
    for (int hart = 0; hart < kHarts; ++hart) world.probe(cluster, hart, page);
  }
  env.run(env.random(0, 60));

  // Second reset, then the held HELLOs of the first life go on
  world.stop_traffic(1u << victim);
  env.reset_cluster(victim, static_cast<int>(env.random(1, 30)));
  env.run(env.random(0, 40));
  env.fabric().hold_pair[victim] = 0;
  env.run_until([&] { return env.live(victim); }, 200, "second release");
  world.start_traffic(0.2, 1u << victim);

  // Same tracker and number as the first life's request
  world.wait_links(1u << victim);
  gen = world.remap(page);
  const int again = world.ring(victim, 0, world.every_hart(), {ChipWorld::addr_action(page)}, {{page, gen}});
  probe_on_complete(world, again);
  world.wait_complete(again);
  if (world.requests[again].seq != 1) env.fail("first request of the second life not numbered 1");
  stream.quiet = 0;
  env.run(env.random(200, 800));
  end_stream(env, world, stream, 1u << victim);
}

// Two clusters reset in the same cycle while requests run, so each one's HELLO
// can be dropped by the other
CHIP_TEST(chip_reset_together) {
  ChipWorld& world = ChipWorld::create(env);
  RequestStream& stream = start_stream(env, world);
  const int first = static_cast<int>((env.options.seed * 3 + 4) % kClusters);
  const int second = (first + 1 + static_cast<int>(env.options.seed % 7)) % kClusters;
  env.run(env.random(300, 1200));
  world.stop_traffic(1u << first | 1u << second);
  const int cycles = static_cast<int>(env.random(1, 40));
  env.reset_cluster(first, cycles);
  env.reset_cluster(second, env.chance(0.5) ? cycles : static_cast<int>(env.random(1, 40)));
  env.run_until([&] { return env.live(first) && env.live(second); }, 200, "release of both clusters");
  world.start_traffic(0.2, 1u << first | 1u << second);
  env.run(env.random(300, 1000));
  end_stream(env, world, stream, 1u << first | 1u << second);
}
