// =============================================================================
// tests_xc_hello.cpp : HELLO handling under a busy ACK channel
// =============================================================================

#include <map>
#include <memory>
#include <vector>

#include "tb_test.h"
#include "tb_world.h"
#include "tb_xc.h"

using namespace tb;
using model::Action;
using model::Mode;

namespace {

constexpr int kHelloPeer = 2;
constexpr int kFlooders[] = {1, 3, 4};
constexpr int kFloodReserve = 12;
constexpr int kLateCounter = 7;

// Bound on the wait of a HELLO at the head of the REQ channel
constexpr uint64_t kHelloBound = 64;

// The HELLO_ACK passes the ACK queue behind ACKs already queued and waits for a transmit credit
constexpr uint64_t kAnswerAllowance = 24;

// =============================================================================
// Pages and requests
// =============================================================================

struct Pages {
  World& world;
  int space = -1;
  std::vector<uint64_t> list;

  Pages(World& target, int count) : world(target) {
    space = world.builder.new_space(Mode::Sv39);
    for (int page = 0; page < count; ++page) {
      list.push_back(0x4000'0000 + (uint64_t(page) << 12));
      world.builder.map(space, list.back(), 0x9000'0000 + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
    }
    world.builder.take_journal();
    for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = world.builder.satp(space, 1);
  }

  Action action(int page) const { return World::addr_action(list[page % list.size()], 1); }
};

void expect_done(World& world, int index, int cluster, uint32_t harts) {
  const Shootdown& shootdown = world.shootdowns[index];
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (!(harts >> hart & 1)) continue;
    const uint8_t seen = model::status_of(shootdown.status_bytes.data(), kClusterHarts * cluster + hart);
    if (seen != model::ST_DONE) {
      world.env.fail(format("request %u: hart %d of cluster %d has status %u, expected done",
                            unsigned(shootdown.seq), hart, cluster, unsigned(seen)));
    }
  }
}

uint32_t some_harts(Env& env, uint32_t allowed = 0xFFFF) {
  uint32_t harts = 0;
  while (harts == 0) harts = static_cast<uint32_t>(env.random(0, 0xFFFF)) & allowed;
  return harts;
}

// =============================================================================
// ACK-channel flood and port watch
// =============================================================================

// Keeps a backlog of ACK-channel messages at the flooding peers: HELLO_ACKs of a generation the
// block does not have, ACKs on no request, and second ACKs of completed requests. The fabric is
// set to give the ACK channel every cycle in which it has a credit, so a REQ-channel flit reaches
// the block only while the block holds all four ACK flits.
class AckFlood {
 public:
  AckFlood(World& world, XcFabric& fabric) : world_(world), fabric_(fabric), env_(world.env) {}

  static AckFlood& attach(World& world, XcFabric& fabric) {
    auto flood = std::make_shared<AckFlood>(world, fabric);
    AckFlood* raw = flood.get();
    world.env.samplers.push_back([flood] { flood->sample(); });
    world.env.monitors.push_back([raw] { raw->refill(); });
    return *raw;
  }

  void start() {
    running_ = true;
    fabric_.ack_first = 1.0;
    fabric_.rx_gap = 0.0;
    pending_.clear();
    owed_ = 0;
    for (int count = 0; count < kFloodReserve; ++count) inject();
  }

  // Sequence numbers restart after a reset of the block, so that a second ACK of an earlier
  // life could complete a new request
  void forget_completed() {
    completed_.clear();
    scanned_ = world_.shootdowns.size();
  }

  void stop() {
    running_ = false;
    fabric_.ack_first = 0.5;
  }

  // Port events, in the cycle the flit is on the link
  struct Seen {
    uint64_t cycle = 0;
    int      type = 0;
    int      peer = 0;
    int      generation = 0;
  };
  std::vector<Seen> into_block;      // HELLOs toward the block
  std::vector<Seen> from_block;      // HELLOs and HELLO_ACKs of the block

  // Flood flits taken by the block
  int acks_taken = 0;
  int answers_taken = 0;

  // ACK flits held by the block, from its credits; a count of zero means an empty ACK buffer
  int held = 0;
  uint64_t watch_from = ~uint64_t(0);
  uint64_t watch_to = ~uint64_t(0);
  uint64_t empty_cycles = 0;
  uint64_t busy_cycles = 0;

  const Seen* first(const std::vector<Seen>& list, int type, int peer, uint64_t since) const {
    for (const Seen& seen : list) {
      if (seen.type == type && seen.peer == peer && seen.cycle >= since) return &seen;
    }
    return nullptr;
  }

 private:
  void inject() {
    const int peer = kFlooders[next_flooder_++ % (sizeof(kFlooders) / sizeof(kFlooders[0]))];
    XcMessage message;
    message.src = peer;
    message.dst = fabric_.cluster;
    const uint64_t draw = env_.random(0, 9);
    if (draw < 4) {
      message.type = kXcHelloAck;
      message.generation = (fabric_.dut_generation() + 8) % kGenerations;
    } else {
      message.type = kXcAck;
      message.tracker = static_cast<int>(env_.random(0, 1));
      message.seq = static_cast<uint16_t>(0xF000 | (stray_++ & 0x0FFF));
      message.status = 0;
      if (draw >= 7 && !completed_.empty()) {
        const Completed& old = completed_[env_.random(0, completed_.size() - 1)];
        message.src = old.peer;
        message.tracker = old.tracker;
        message.seq = old.seq;
        message.status = old.status;
      }
    }
    const std::vector<uint64_t> flits = message.flits();
    ++pending_[flits[0]];
    fabric_.inject_raw(message.src, kVcAck, flits, {3});
  }

  // One new message for every flood flit the block took, so that the backlog stays put
  void refill() {
    collect_completed();
    if (!running_) return;
    for (; owed_ > 0; --owed_) inject();
  }

  // Second ACKs only for requests whose completion record was seen, so that none can be taken
  void collect_completed() {
    for (; scanned_ < world_.shootdowns.size(); ++scanned_) {
      const Shootdown& shootdown = world_.shootdowns[scanned_];
      if (!shootdown.completed && !shootdown.abandoned) break;
      if (shootdown.abandoned) continue;
      for (int peer : kFlooders) {
        const XcFabric::RemoteTrack* track = fabric_.track(static_cast<int>(scanned_), peer);
        if (track && track->ack_delivered != 0) {
          completed_.push_back({peer, track->tracker, shootdown.seq, track->status});
        }
      }
    }
  }

  void sample() {
    Vpt_top& dut = env_.dut();
    const uint64_t now = env_.cycle();
    if (env_.in_reset() || env_.reset_release_cycles() > 0) {
      held = 0;
      return;
    }

    // Credits first: a credit on the port means its slot is already free
    if (dut.xc_rx_credit_o >> kVcAck & 1) --held;
    if (now >= watch_from && now < watch_to) {
      if (held <= 0) {
        ++empty_cycles;
      } else {
        ++busy_cycles;
      }
    }

    if (dut.xc_rx_valid_i && dut.xc_rx_head_i) {
      const uint64_t head = dut.xc_rx_flit_i;
      const int type = static_cast<int>(head & 0xF);
      const int source = static_cast<int>(head >> 4 & 7);
      if ((dut.xc_rx_vc_i & 1) == kVcAck) {
        auto found = pending_.find(head);
        if (found != pending_.end()) {
          if (--found->second == 0) pending_.erase(found);
          if (type == kXcAck) ++acks_taken;
          if (type == kXcHelloAck) ++answers_taken;
          ++owed_;
        }
      } else if (type == kXcHello) {
        into_block.push_back({now, type, source, static_cast<int>(head >> 11 & 0xF)});
      }
    }
    if (dut.xc_rx_valid_i && (dut.xc_rx_vc_i & 1) == kVcAck) ++held;

    if (dut.xc_tx_valid_o && dut.xc_tx_head_o) {
      const uint64_t head = dut.xc_tx_flit_o;
      const int type = static_cast<int>(head & 0xF);
      if (type == kXcHello || type == kXcHelloAck) {
        from_block.push_back({now, type, static_cast<int>(head >> 7 & 7), static_cast<int>(head >> 11 & 0xF)});
      }
    }
  }

  struct Completed {
    int      peer = 0;
    int      tracker = 0;
    uint16_t seq = 0;
    uint32_t status = 0;
  };

  World& world_;
  XcFabric& fabric_;
  Env& env_;
  bool running_ = false;
  int owed_ = 0;
  unsigned next_flooder_ = 0;
  unsigned stray_ = 0;
  size_t scanned_ = 0;
  std::vector<Completed> completed_;
  std::map<uint64_t, int> pending_;
};

// =============================================================================
// ACK_DROPPED from a quiet link to a quiet link
// =============================================================================

class DroppedAcks {
 public:
  DroppedAcks(World& world, XcFabric& fabric, const AckFlood& flood) : world_(world), fabric_(fabric), flood_(flood) {
    fabric_.wait_quiet(20000);
    world_.env.run(16);
    world_.select_counter(kLateCounter, cnt_select(kEvAckDropped, 0));
    world_.env.run(16);
    base_ = world_.read_counter(kLateCounter);
    late_ = fabric_.late_acks;
    unsure_ = fabric_.late_acks_unsure;
    flooded_ = flood_.acks_taken;
  }

  int check() {
    fabric_.wait_quiet(40000);
    world_.env.run(16);
    const int seen = static_cast<int>(world_.read_counter(kLateCounter) - base_);
    const int least = fabric_.late_acks - late_ + flood_.acks_taken - flooded_;
    const int most = least + fabric_.late_acks_unsure - unsure_;
    if (seen < least || seen > most) {
      world_.env.fail(format("ACK_DROPPED counted %d, expected %d to %d", seen, least, most));
    }
    return seen;
  }

 private:
  World& world_;
  XcFabric& fabric_;
  const AckFlood& flood_;
  uint64_t base_ = 0;
  int late_ = 0;
  int unsure_ = 0;
  int flooded_ = 0;
};

uint32_t cluster_harts(const Shootdown& shootdown, int cluster) {
  uint32_t harts = 0;
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (model::target_bit(shootdown.request.targets, kClusterHarts * cluster + hart)) harts |= 1u << hart;
  }
  return harts;
}

// =============================================================================
// A peer's HELLO behind a flooded ACK channel
// =============================================================================

// The peer resets while it holds two REQs of the block. With the block reset just before, the block
// still waits for the peer's HELLO_ACK, which the peer delays, and answers the HELLO with its own
// HELLO again as well.
void hello_under_flood(Env& env, bool block_reset) {
  PeerConfig holding;
  holding.kind = PeerKind::Slow;
  holding.ack_delay_min = 300;
  holding.ack_delay_max = 500;
  if (block_reset) holding.hello_ack_latency = 600;
  XcFabric& fabric = XcFabric::create(env);
  fabric.configure(kHelloPeer, holding);
  World& world = World::create(env);
  fabric.bind(world);
  fabric.wait_handshake();
  fabric.set_timeout(0);
  AckFlood& flood = AckFlood::attach(world, fabric);

  Pages pages(world, 8);
  const uint32_t local = world.all_harts_mask();
  XcPeer& peer = fabric.peer(kHelloPeer);

  // Completed requests to the flooding peers give the flood its second ACKs
  std::vector<int> requests;
  for (int round = 0; round < 3; ++round) {
    for (int cluster : kFlooders) {
      requests.push_back(ring_checked(world, round % kNumHarts, remote_targets(world, 0, cluster, some_harts(env)),
                                      {pages.action(round)}));
    }
  }
  world.wait_all_complete(10000);
  std::unique_ptr<DroppedAcks> dropped;
  if (!block_reset) dropped = std::make_unique<DroppedAcks>(world, fabric, flood);

  // The peer holds two REQs of the block, and a third waits for a tracker
  std::vector<int> held;
  for (int request = 0; request < 3; ++request) {
    held.push_back(ring_checked(world, request % kNumHarts,
                                remote_targets(world, local, kHelloPeer, 0x00FFu << request), {pages.action(request)}));
  }
  env.run_until([&] { return peer.busy_contexts() == kTrackers; }, 2000, "two REQs held by the peer");

  // Flood first, so that the HELLO finds the ACK channel busy
  flood.start();
  uint64_t release_cycle = 0;
  if (block_reset) {
    env.run(40);
    env.assert_reset(true);
    world.note_reset();
    requests.clear();
    held.clear();
    env.run(4);
    env.assert_reset(false);
    env.run(kResetRelease);
    release_cycle = env.cycle();
    flood.forget_completed();
    flood.start();
  }
  env.run(40);
  const uint64_t reset_cycle = env.cycle();
  fabric.reset_peer(kHelloPeer);

  // Requests to the other peers, whose ACKs join the flood
  for (int round = 0; round < 3; ++round) {
    const int cluster = kFlooders[round];
    requests.push_back(ring_checked(world, (3 + round) % kNumHarts,
                                    remote_targets(world, local, cluster, some_harts(env)), {pages.action(round + 3)}));
  }

  env.run_until([&] { return flood.first(flood.into_block, kXcHello, kHelloPeer, reset_cycle) != nullptr; }, 4000,
                "the peer's HELLO at the block");
  const uint64_t hello_in = flood.first(flood.into_block, kXcHello, kHelloPeer, reset_cycle)->cycle;
  flood.watch_from = hello_in + 1;

  // Handled: the HELLO_ACK or the block's second HELLO of its life leaves
  auto again = [&]() -> const AckFlood::Seen* {
    int count = 0;
    for (const AckFlood::Seen& seen : flood.from_block) {
      if (seen.type != kXcHello || seen.peer != kHelloPeer || seen.cycle < release_cycle) continue;
      if (++count == 2) return &seen;
    }
    return nullptr;
  };
  auto handled = [&]() -> const AckFlood::Seen* {
    const AckFlood::Seen* answer = flood.first(flood.from_block, kXcHelloAck, kHelloPeer, hello_in);
    const AckFlood::Seen* hello = again();
    if (!answer) return hello;
    return hello && hello->cycle < answer->cycle ? hello : answer;
  };
  const uint64_t limit = kHelloBound + kAnswerAllowance;
  env.run_until([&] { return handled() != nullptr || env.cycle() > hello_in + limit; }, limit + 200, "the bound");
  const AckFlood::Seen* first = handled();
  const uint64_t waited = first ? first->cycle - hello_in : env.cycle() - hello_in;
  flood.watch_to = first ? first->cycle : env.cycle();
  report_figure("xc_hello_flood_wait", double(waited), "cycles");
  report_figure("xc_hello_flood_empty_ack_buffer", double(flood.empty_cycles), "cycles");
  if (flood.empty_cycles != 0) {
    env.fail(format("the block's ACK buffer was seen empty in %llu of the %llu cycles the HELLO waited, so the "
                    "flood did not hold the channel", (unsigned long long)flood.empty_cycles,
                    (unsigned long long)(flood.empty_cycles + flood.busy_cycles)));
  }
  if (!first) {
    env.fail(format("cluster %d's HELLO was not handled within %llu cycles of reaching the block under the ACK "
                    "flood (bound %llu plus %llu to leave)", kHelloPeer, (unsigned long long)limit,
                    (unsigned long long)kHelloBound, (unsigned long long)kAnswerAllowance));
  }

  // The HELLO_ACK, with the peer's generation, and after a reset of the block its HELLO again
  env.run_until([&] { return flood.first(flood.from_block, kXcHelloAck, kHelloPeer, hello_in) != nullptr &&
                             (!block_reset || again() != nullptr); },
                2000, block_reset ? "the HELLO_ACK and the HELLO sent again" : "the HELLO_ACK");
  const AckFlood::Seen* answer = flood.first(flood.from_block, kXcHelloAck, kHelloPeer, hello_in);
  if (answer->generation != peer.generation) {
    env.fail(format("HELLO_ACK carries generation %d, expected %d", answer->generation, peer.generation));
  }

  // The flood goes on while the copies and new requests in both directions are answered
  for (int round = 0; round < 4; ++round) {
    requests.push_back(ring_checked(world, round % kNumHarts,
                                    remote_targets(world, local, kHelloPeer, some_harts(env)), {pages.action(round)}));
    const int cluster = round == 3 ? kHelloPeer : kFlooders[round];
    fabric.issue(cluster, some_harts(env, local), {pages.action(round + 1)}, round);
    env.run(env.random(20, 200));
  }
  env.run(1000);
  flood.stop();
  world.wait_all_complete(20000);
  fabric.wait_quiet(20000);

  for (size_t request = 0; request < held.size(); ++request) {
    expect_done(world, held[request], kHelloPeer, 0x00FFu << request);
  }
  for (int index : requests) {
    for (int cluster = 0; cluster < kClusters; ++cluster) {
      const uint32_t harts = cluster == fabric.cluster ? 0 : cluster_harts(world.shootdowns[index], cluster);
      if (harts != 0) expect_done(world, index, cluster, harts);
    }
  }
  if (!block_reset && fabric.resent_reqs < kTrackers) {
    env.fail(format("%d REQs were sent again after the HELLO, expected at least %d", fabric.resent_reqs, kTrackers));
  }
  for (int cluster : {kHelloPeer, kFlooders[0], kFlooders[1], kFlooders[2]}) {
    for (const PeerRequest& request : fabric.peer(cluster).requests) {
      if (!request.dropped && !request.acked) {
        env.fail(format("request %u of cluster %d never acknowledged", unsigned(request.seq), cluster));
      }
    }
  }
  report_figure("xc_hello_flood_acks", double(flood.acks_taken), "ACKs");
  report_figure("xc_hello_flood_answers", double(flood.answers_taken), "HELLO_ACKs");
  if (dropped) dropped->check();
}

// =============================================================================
// Timeouts of the block while the HELLO waits under the flood
// =============================================================================

// Requests to the resetting peer and to a silent cluster time out while the HELLO waits, at an
// offset from its arrival that the seed sweeps. Each timeout in the wait may add a cycle to the
// bound, and one in the cycle of the handling counts as before it.
void hello_under_flood_with_timeouts(Env& env) {
  constexpr int kSilent = 5;
  constexpr uint32_t kTimeout = 600;
  PeerConfig holding;
  holding.kind = PeerKind::Slow;
  holding.ack_delay_min = 1500;
  holding.ack_delay_max = 1800;
  PeerConfig silent;
  silent.kind = PeerKind::Silent;
  XcFabric& fabric = XcFabric::create(env);
  fabric.configure(kHelloPeer, holding);
  fabric.configure(kSilent, silent);
  World& world = World::create(env);
  fabric.bind(world);
  fabric.wait_handshake();
  fabric.set_timeout(kTimeout);
  AckFlood& flood = AckFlood::attach(world, fabric);

  Pages pages(world, 8);
  const uint32_t local = world.all_harts_mask();
  XcPeer& peer = fabric.peer(kHelloPeer);
  for (int cluster : kFlooders) {
    ring_checked(world, 0, remote_targets(world, 0, cluster, some_harts(env)), {pages.action(cluster)});
  }
  world.wait_all_complete(10000);
  DroppedAcks dropped(world, fabric, flood);

  // Two REQs held by the peer and two requests that wait for the silent cluster's HELLO_ACK
  std::vector<int> timing;
  for (int request = 0; request < 2; ++request) {
    timing.push_back(ring_checked(world, request % kNumHarts, remote_targets(world, local, kHelloPeer, 0x0F0Fu),
                                  {pages.action(request)}));
    timing.push_back(ring_checked(world, (request + 2) % kNumHarts, remote_targets(world, 0, kSilent, 0x0001u),
                                  {pages.action(request + 2)}));
  }
  env.run_until([&] { return peer.busy_contexts() == kTrackers; }, 2000, "two REQs held by the peer");

  // The timer starts at dispatch, 9 cycles before the REQ head. The peer resets from 80 cycles
  // before the first timeout can take effect to 40 cycles after.
  flood.start();
  const uint64_t first_req = fabric.track(timing.front(), kHelloPeer)->req_sent;
  const int64_t lead = int64_t((env.options.seed * 37) % 121) - 40;
  const uint64_t reset_at = first_req - 9 + kTimeout - lead;
  if (env.cycle() + 40 > reset_at) env.fail("setup took too long for the chosen offset");
  env.run(reset_at - env.cycle());
  const uint64_t reset_cycle = env.cycle();
  fabric.reset_peer(kHelloPeer);

  env.run_until([&] { return flood.first(flood.into_block, kXcHello, kHelloPeer, reset_cycle) != nullptr; }, 4000,
                "the peer's HELLO at the block");
  const uint64_t hello_in = flood.first(flood.into_block, kXcHello, kHelloPeer, reset_cycle)->cycle;
  flood.watch_from = hello_in + 1;
  const uint64_t most = kHelloBound + timing.size() + kAnswerAllowance;
  env.run_until([&] { return flood.first(flood.from_block, kXcHelloAck, kHelloPeer, hello_in) != nullptr ||
                             env.cycle() > hello_in + most; },
                most + 200, "the bound");
  const AckFlood::Seen* answer = flood.first(flood.from_block, kXcHelloAck, kHelloPeer, hello_in);
  const uint64_t handled = answer ? answer->cycle : env.cycle();
  flood.watch_to = handled;

  // Timeouts whose status vector was written in the wait, or shortly after it
  int timeouts = 0;
  for (int index : timing) {
    const Shootdown& shootdown = world.shootdowns[index];
    timeouts += shootdown.status_written && shootdown.status_aw_cycle >= hello_in &&
                shootdown.status_aw_cycle <= handled + 40;
  }
  const uint64_t limit = kHelloBound + timeouts + kAnswerAllowance;
  report_figure("xc_hello_flood_timeout_lead", double(lead), "cycles");
  report_figure("xc_hello_flood_timeout_wait", double(handled - hello_in), "cycles");
  report_figure("xc_hello_flood_timeouts_in_wait", double(timeouts), "requests");
  if (flood.empty_cycles != 0) {
    env.fail(format("the block's ACK buffer was seen empty in %llu of the %llu cycles the HELLO waited, so the "
                    "flood did not hold the channel", (unsigned long long)flood.empty_cycles,
                    (unsigned long long)(flood.empty_cycles + flood.busy_cycles)));
  }
  if (!answer || handled - hello_in > limit) {
    env.fail(format("cluster %d's HELLO was not answered within %llu cycles of reaching the block under the ACK "
                    "flood (bound %llu, %d timeouts, %llu to leave)", kHelloPeer, (unsigned long long)limit,
                    (unsigned long long)kHelloBound, timeouts, (unsigned long long)kAnswerAllowance));
  }
  if (answer->generation != peer.generation) {
    env.fail(format("HELLO_ACK carries generation %d, expected %d", answer->generation, peer.generation));
  }

  // Every timed request times out, and both trackers to the peer serve new requests
  env.run(300);
  flood.stop();
  world.wait_all_complete(20000);
  for (int index : timing) {
    const Shootdown& shootdown = world.shootdowns[index];
    for (int cluster : {kHelloPeer, kSilent}) {
      const uint32_t harts = cluster_harts(shootdown, cluster);
      for (int hart = 0; hart < kClusterHarts; ++hart) {
        if (!(harts >> hart & 1)) continue;
        if (model::status_of(shootdown.status_bytes.data(), kClusterHarts * cluster + hart) != model::ST_TIMEOUT) {
          env.fail(format("request %u: hart %d of cluster %d did not time out", unsigned(shootdown.seq), hart,
                          cluster));
        }
      }
    }
  }
  fabric.wait_quiet(20000);
  PeerConfig prompt;
  fabric.configure(kHelloPeer, prompt);
  std::vector<int> after;
  for (int request = 0; request < 2; ++request) {
    after.push_back(ring_checked(world, request % kNumHarts, remote_targets(world, local, kHelloPeer, 0x00F0u),
                                 {pages.action(request + 4)}));
  }
  world.wait_all_complete(5000);
  for (int index : after) expect_done(world, index, kHelloPeer, 0x00F0u);
  dropped.check();
}

}  // namespace

TB_TEST(xc_hello_flood) { hello_under_flood(env, false); }

TB_TEST(xc_hello_flood_again) { hello_under_flood(env, true); }


TB_TEST(xc_hello_flood_timeout) { hello_under_flood_with_timeouts(env); }
