// =============================================================================
// tests_xc_credit.cpp : timeouts of requests whose REQ lacks credits
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "tb_test.h"
#include "tb_world.h"
#include "tb_xc.h"

using namespace tb;

namespace {

constexpr int      kLogTimeout    = 4;
constexpr int      kLogBadAck     = 8;
constexpr uint64_t kStaleTracker  = 3;
constexpr uint32_t kTimeout       = 200;
constexpr uint64_t kScanCycles    = 35;
constexpr uint64_t kLocalLatency  = 40;
constexpr int      kMemoryLatency = 4;
constexpr int      kQuietPeer     = 2;
constexpr int      kOtherPeer     = 1;
constexpr uint32_t kTargetHart    = 0x0010;
constexpr uint64_t kLateAckDelay  = 4000;
constexpr uint64_t kReqHeadAfter  = 8;
constexpr uint64_t kForever       = ~uint64_t(0) >> 1;

// The ports do not show dispatch, so 40 cycles are allowed after the last
// payload beat for decode, hand-off and the status write, on top of the scan.
constexpr uint64_t kDispatchAllowance = 40;

// =============================================================================
// Timed-out requests
// =============================================================================

struct TimedOut {
  int index = -1;
  int cluster = 0;
  uint32_t harts = 0;
  uint64_t payload = 0;
  std::string name;
};

uint64_t payload_beat(World& world, int index) {
  world.env.run_until([&] { return world.shootdowns[index].payload_read; }, 1000, "the payload read");
  return world.shootdowns[index].last_payload_beat;
}

uint64_t bound_of(const TimedOut& request) { return request.payload + kDispatchAllowance + kTimeout + kScanCycles; }

// Runs to the latest cycle at which the request may complete. One still open
// is waited for later, so that its figures are printed, and the test fails.
void await_bound(World& world, const TimedOut& request) {
  Env& env = world.env;
  const uint64_t bound = bound_of(request);
  const uint64_t limit = (bound > env.cycle() ? bound - env.cycle() : 0) + 2;
  env.run_until([&] { return world.shootdowns[request.index].completed || env.cycle() > bound; }, limit,
                "the timeout bound");
  if (!world.shootdowns[request.index].completed) {
    env.fail_later(format("%s request %u is not complete %llu cycles after its last payload beat, SD_TIMEOUT %u",
                          request.name.c_str(), unsigned(world.shootdowns[request.index].seq),
                          (unsigned long long)(bound - request.payload), kTimeout));
  }
}

// Status vector no earlier than SD_TIMEOUT after the last payload beat, as
// dispatch comes after it, and the completion record within the bound
void check_written(World& world, const TimedOut& request, const std::string& test) {
  Env& env = world.env;
  const Shootdown& shootdown = world.shootdowns[request.index];
  const uint64_t status = shootdown.status_aw_cycle - request.payload;
  const uint64_t record = shootdown.completion_aw_cycle - request.payload;
  report_figure(test + "_" + request.name + "_payload_to_status", double(status), "cycles");
  report_figure(test + "_" + request.name + "_payload_to_record", double(record), "cycles");

  if (status < kTimeout) {
    env.fail_later(format("%s request %u wrote its status vector %llu cycles after its last payload beat, "
                          "before SD_TIMEOUT %u", request.name.c_str(), unsigned(shootdown.seq),
                          (unsigned long long)status, kTimeout));
  }
  if (shootdown.completion_aw_cycle > bound_of(request)) {
    env.fail_later(format("%s request %u wrote its completion record %llu cycles after its last payload beat, "
                          "expected at most %llu", request.name.c_str(), unsigned(shootdown.seq),
                          (unsigned long long)record, (unsigned long long)(bound_of(request) - request.payload)));
  }

  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (!(request.harts >> hart & 1)) continue;
    const uint8_t seen = model::status_of(shootdown.status_bytes.data(), kClusterHarts * request.cluster + hart);
    if (seen != model::ST_TIMEOUT) {
      env.fail(format("%s request %u: hart %d of cluster %d has status %u, expected timed out", request.name.c_str(),
                      unsigned(shootdown.seq), hart, request.cluster, unsigned(seen)));
    }
  }
}

// One timeout entry for each request, naming its initiator and cluster
void expect_timeout_entries(World& world, const std::vector<uint64_t>& entries,
                            const std::vector<TimedOut>& requests) {
  Env& env = world.env;
  if (count_kind(entries, kLogTimeout) != int(requests.size()) || entries.size() != requests.size()) {
    env.fail(format("error log holds %zu entries, %d of them timeouts, expected %zu timeouts alone", entries.size(),
                    count_kind(entries, kLogTimeout), requests.size()));
  }
  for (const TimedOut& request : requests) {
    const Shootdown& shootdown = world.shootdowns[request.index];
    bool found = false;
    for (uint64_t entry : entries) {
      if (int(entry >> 60) != kLogTimeout || (entry & 0xFFFF) != shootdown.seq) continue;
      found = true;
      if (int(entry >> 56 & 0xF) != shootdown.initiator || (entry >> 24 & 0xFF) != (1u << request.cluster)) {
        env.fail(format("timeout entry 0x%016llx of request %u, expected hart %d and clusters 0x%02x",
                        (unsigned long long)entry, unsigned(shootdown.seq), shootdown.initiator,
                        1u << request.cluster));
      }
    }
    if (!found) env.fail(format("no timeout entry for %s request %u", request.name.c_str(), unsigned(shootdown.seq)));
  }
}

// =============================================================================
// REQ cut off by the fabric's credits
// =============================================================================

// An eight-action REQ stops after its head and three flits, because the
// fabric returns no REQ credit, and a one-action request to the same hart
// waits behind it. The quiet peer answers a REQ only after every check of the
// test. With a long hold, a local request and a request to another peer are
// rung while the link is still held.
void held_req(Env& env, const std::string& test, uint64_t hold, bool later_in_hold) {
  Bench bench = make_bench(env, {{kQuietPeer, slow_peer(kLateAckDelay, kLateAckDelay)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  if (!fabric.present(kQuietPeer) || !fabric.present(kOtherPeer)) env.fail("a peer of the test is the block");
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = kMemoryLatency;
  fabric.set_timeout(kTimeout);
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  fabric.wait_quiet(5000);

  // First REQ out of credits, second request behind it
  if (fabric.dut_credits(kVcReq) != kLinkBuffer) env.fail("REQ credits not all back before the first request");
  fabric.credit_hold_until[kVcReq] = kForever;
  const int first = ring_checked(world, 0, remote_targets(world, 0, kQuietPeer, kTargetHart), actions_of(scene, 0, 8));
  env.run_until([&] { return fabric.dut_inside(kVcReq) && fabric.dut_credits(kVcReq) == 0; }, 1000,
                "the first REQ to use up its credits");
  const uint64_t stalled = env.cycle();
  const int second = ring_checked(world, 1 % kNumHarts, remote_targets(world, 0, kQuietPeer, kTargetHart),
                                  actions_of(scene, 1, 1));
  fabric.credit_hold_until[kVcReq] = stalled + hold;

  std::vector<TimedOut> timed;
  timed.push_back({first, kQuietPeer, kTargetHart, payload_beat(world, first), "first"});
  timed.push_back({second, kQuietPeer, kTargetHart, payload_beat(world, second), "second"});
  await_bound(world, timed[0]);
  await_bound(world, timed[1]);

  // Later requests while the link is still held
  if (later_in_hold) {
    scene.remap(2);
    const int own = ring_checked(world, 2 % kNumHarts, world.own_targets(local), actions_of(scene, 2, 1));
    world.wait_complete(own, 1000);
    const Shootdown& done = world.shootdowns[own];
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (model::status_of(done.status_bytes.data(), kClusterHarts * world.cluster + hart) != model::ST_DONE) {
        env.fail(format("local request %u: hart %d not done", unsigned(done.seq), hart));
      }
    }
    const uint64_t latency = done.completion_aw_cycle - done.last_payload_beat;
    report_figure(test + "_local_payload_to_record", double(latency), "cycles");
    if (latency > kLocalLatency) {
      env.fail_later(format("local request %u wrote its completion record %llu cycles after its last payload beat, "
                            "expected at most %llu", unsigned(done.seq), (unsigned long long)latency,
                            (unsigned long long)kLocalLatency));
    }
    scene.warm(local);

    const int other = ring_checked(world, 3 % kNumHarts, remote_targets(world, 0, kOtherPeer, 0x0001),
                                   actions_of(scene, 3, 1));
    timed.push_back({other, kOtherPeer, 0x0001, payload_beat(world, other), "other"});
    await_bound(world, timed.back());
    if (env.cycle() >= stalled + hold) env.fail("the requests rung in the hold outlasted it");
  }

  // Statuses, figures and log entries, after the hold if need be
  for (const TimedOut& request : timed) world.wait_complete(request.index, hold + 2000);
  for (const TimedOut& request : timed) check_written(world, request, test);
  expect_timeout_entries(world, drain_log(world), timed);

  // Rest of the first REQ once the credits flow, and no REQ of a timed-out one
  env.run_until([&] { return fabric.track(first, kQuietPeer) != nullptr; }, hold + 2000,
                "the tail of the first REQ");
  const XcFabric::RemoteTrack* sent = fabric.track(first, kQuietPeer);
  if (sent->req_sent >= stalled) env.fail("the first REQ's head left after the credits ran out");
  report_figure(test + "_first_head_to_tail", double(env.cycle() - sent->req_sent), "cycles");
  report_figure(test + "_first_handoff_to_record",
                double(int64_t(world.shootdowns[first].completion_aw_cycle) - int64_t(sent->req_sent - kReqHeadAfter)),
                "cycles");
  env.run_until([&] { return fabric.peer(kQuietPeer).reqs_taken >= 1; }, 1000, "the quiet peer to take the REQ");
  env.run(100);
  for (size_t request = 1; request < timed.size(); ++request) {
    if (fabric.track(timed[request].index, timed[request].cluster)) {
      env.fail(format("%s request %u sent its REQ after it timed out", timed[request].name.c_str(),
                      unsigned(world.shootdowns[timed[request].index].seq)));
    }
  }

  // Another peer served again
  const int after = ring_checked(world, 0, remote_targets(world, 0, kOtherPeer, 0x0100), actions_of(scene, 4, 1));
  world.wait_complete(after, 2000);
  const Shootdown& served = world.shootdowns[after];
  if (model::status_of(served.status_bytes.data(), kClusterHarts * kOtherPeer + 8) != model::ST_DONE) {
    env.fail(format("request %u to cluster %d after the hold is not done", unsigned(served.seq), kOtherPeer));
  }
  report_figure(test + "_after_doorbell_to_record", double(served.completion_aw_cycle - served.doorbell_cycle),
                "cycles");

  // Late ACK on the first REQ's tracker
  fabric.wait_quiet(kLateAckDelay + 4000);
  env.run(20);
  const std::vector<uint64_t> entries = drain_log(world);
  if (entries.size() != 1 || count_kind(entries, kLogBadAck) != 1) {
    env.fail(format("error log holds %zu entries after the late ACK, expected one late-ACK entry", entries.size()));
  }
  const uint64_t entry = entries[0];
  if (int(entry >> 17 & 7) != kQuietPeer || (entry >> 20 & 3) != kStaleTracker ||
      (entry & 0xFFFF) != world.shootdowns[first].seq || int(entry >> 16 & 1) != sent->tracker) {
    env.fail(format("late-ACK entry 0x%016llx, expected cluster %d, reason %llu, request %u on tracker %d",
                    (unsigned long long)entry, kQuietPeer, (unsigned long long)kStaleTracker,
                    unsigned(world.shootdowns[first].seq), sent->tracker));
  }
  if (fabric.peer(kQuietPeer).reqs_taken != 1) {
    env.fail(format("cluster %d took %d REQs, expected 1", kQuietPeer, fabric.peer(kQuietPeer).reqs_taken));
  }
}

// =============================================================================
// Full table behind a held slot
// =============================================================================

constexpr int      kTableSlots   = 32;
constexpr uint64_t kDueBound     = 35;
constexpr uint64_t kCrowdBound   = 40;
constexpr uint64_t kRecordAfter  = 40;
constexpr uint64_t kRegisterSlip = 3;
constexpr int      kLogEntries   = 16;
constexpr uint64_t kWaitingSpell = 2000;

// Status vector of a request to one remote hart: that target timed out, the
// others not targeted
void expect_one_timed_out(World& world, int index, int cluster, int hart) {
  Env& env = world.env;
  const Shootdown& shootdown = world.shootdowns[index];
  if (shootdown.status_bytes.size() < 32) {
    env.fail(format("request %u: status vector not seen", unsigned(shootdown.seq)));
    return;
  }
  for (int target = 0; target < 8 * 16; ++target) {
    const uint8_t seen = model::status_of(shootdown.status_bytes.data(), target);
    const uint8_t expected = target == kClusterHarts * cluster + hart ? model::ST_TIMEOUT : 0;
    if (seen != expected) {
      env.fail(format("request %u: target %d has status %u, expected %u", unsigned(shootdown.seq), target,
                      unsigned(seen), unsigned(expected)));
    }
  }
}

// Completion record as the specification lays it out
void expect_record(World& world, int index, unsigned done, unsigned timed_out) {
  Env& env = world.env;
  const Shootdown& shootdown = world.shootdowns[index];
  const uint64_t low = world.mem.read64(shootdown.base + 160);
  const uint64_t high = world.mem.read64(shootdown.base + 168);
  const uint64_t expected = uint64_t(shootdown.seq) | uint64_t(1) << 16 | uint64_t(done) << 32 |
                            uint64_t(timed_out) << 48;
  if (low != expected || high != 0) {
    env.fail(format("request %u: completion record 0x%016llx_%016llx, expected 0x%016llx", unsigned(shootdown.seq),
                    (unsigned long long)high, (unsigned long long)low, (unsigned long long)expected));
  }
}

// The first REQ stops after its head and three flits and its request times
// out, which leaves its slot held. The quiet peer answers it only after every
// check of the test. With SD_TIMEOUT disabled the other 31
// slots fill with requests to the same cluster, the next doorbell is refused,
// and the timeout written again ends the 31 before their REQs start.
void table_full(Env& env, const std::string& test) {
  Bench bench = make_bench(env, {{kQuietPeer, slow_peer(kLateAckDelay, kLateAckDelay)}});
  World& world = bench.world;
  XcFabric& fabric = bench.fabric;
  if (!fabric.present(kQuietPeer)) env.fail("the quiet peer is the block");
  env.axi().cfg.latency_min = env.axi().cfg.latency_max = kMemoryLatency;
  fabric.set_timeout(kTimeout);
  Scene scene(world, 8);
  const uint32_t local = world.all_harts_mask();
  scene.warm(local);
  fabric.wait_quiet(5000);

  // First REQ out of credits
  if (fabric.dut_credits(kVcReq) != kLinkBuffer) env.fail("REQ credits not all back before the first request");
  fabric.credit_hold_until[kVcReq] = kForever;
  const int first = ring_checked(world, 0, remote_targets(world, 0, kQuietPeer, kTargetHart), actions_of(scene, 0, 8));
  env.run_until([&] { return fabric.dut_inside(kVcReq) && fabric.dut_credits(kVcReq) == 0; }, 1000,
                "the first REQ to use up its credits");
  const uint64_t stalled = env.cycle();

  const TimedOut head{first, kQuietPeer, kTargetHart, payload_beat(world, first), "first"};
  await_bound(world, head);
  world.wait_complete(first, 2000);
  check_written(world, head, test);
  expect_record(world, first, 0, 1);
  expect_timeout_entries(world, drain_log(world), {head});

  // The slot stays in use until the link reads the last action, which the
  // checker's count of slots does not know, so it is marked held here.
  env.run_until([&] { return world.shootdowns[first].freed; }, 1000, "the first completion's write response");
  world.shootdowns[first].freed = false;

  // Every other slot taken, no timeout
  fabric.set_timeout(0);
  std::vector<int> waiting;
  std::vector<int> waiting_hart;
  std::vector<uint16_t> last_seq(kNumHarts, 0);
  last_seq[0] = world.shootdowns[first].seq;
  for (int request = 0; request < kTableSlots - 1; ++request) {
    const int initiator = (request + 1) % kNumHarts;
    const int hart = (request + 1) % kClusterHarts;
    const int index = ring_checked(world, initiator, remote_targets(world, 0, kQuietPeer, 1u << hart),
                                   actions_of(scene, request % 8, 1));
    if (index < 0) return;
    waiting.push_back(index);
    waiting_hart.push_back(hart);
    last_seq[initiator] = world.shootdowns[index].seq;
  }

  // Doorbell refused with reason 1, and nothing of it read
  const uint64_t refused_base = world.alloc_payload();
  bool refused_read = false;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    if (event.addr >= refused_base && event.addr < refused_base + 256) refused_read = true;
  };
  const int refuser = 1 % kNumHarts;
  const RingResult refused = world.ring(refuser, remote_targets(world, 0, kQuietPeer, 0x0001),
                                        actions_of(scene, 0, 1), refused_base);
  if (refused.accepted) {
    env.fail("doorbell accepted with every slot in use");
  } else {
    if ((refused.status >> 16 & 7) != 1) {
      env.fail(format("refused doorbell: STATUS 0x%08x, expected reason 1", refused.status));
    }
    if ((refused.status & 0xFFFF) != last_seq[refuser]) {
      env.fail(format("refused doorbell: STATUS 0x%08x, expected sequence %u of the hart's last request",
                      refused.status, unsigned(last_seq[refuser])));
    }
  }
  env.run(kWaitingSpell);
  for (int index : waiting) {
    if (world.shootdowns[index].status_written || world.shootdowns[index].completed) {
      env.fail(format("request %u wrote its status with SD_TIMEOUT 0", unsigned(world.shootdowns[index].seq)));
    }
  }
  if (fabric.dut_inside(kVcReq) == false || fabric.track(first, kQuietPeer)) {
    env.fail("the first REQ is no longer held");
  }

  // Timeout written again, taking the waiting requests at once
  const ApbResult retime = env.apb().write(kRegSdTimeout, kTimeout);
  if (retime.error) env.fail("SD_TIMEOUT write refused");
  fabric.timeout = kTimeout;

  // All 31 fall due at the write, so each takes effect within 35 cycles of it
  // or 40 after the second write response of the 30th to complete
  const auto freed_count = [&] {
    return std::count_if(waiting.begin(), waiting.end(), [&](int index) { return world.shootdowns[index].freed; });
  };
  env.run_until([&] { return freed_count() >= int(waiting.size()) - 1; }, kWaitingSpell,
                "the second write responses of all but one waiting request");
  const uint64_t crowd_response = env.cycle();
  report_figure(test + "_retime_to_next_to_last_response", double(crowd_response - retime.cycle), "cycles");
  const uint64_t bound = std::max(retime.cycle + kDueBound, crowd_response + kCrowdBound) + kRegisterSlip;
  env.run_until([&] { return env.cycle() >= bound; }, bound - env.cycle() + 20, "the bound");
  const ApbResult log_status = env.apb().read(kRegErrStatus);
  const uint32_t expected_status = uint32_t(kLogEntries) | uint32_t(kTableSlots - 1 - kLogEntries) << 8 | 1u << 16;
  if (log_status.data != expected_status) {
    env.fail_later(format("ERR_STATUS 0x%08x %llu cycles after the second last response, expected 0x%08x",
                          log_status.data, (unsigned long long)(log_status.cycle - crowd_response), expected_status));
  }
  ApbResult settled = log_status;
  while (settled.data != expected_status && settled.cycle < retime.cycle + kWaitingSpell) {
    settled = env.apb().read(kRegErrStatus);
  }
  if (settled.data != expected_status) {
    env.fail(format("ERR_STATUS 0x%08x %llu cycles after SD_TIMEOUT was written, expected 0x%08x", settled.data,
                    (unsigned long long)(settled.cycle - retime.cycle), expected_status));
  }

  // Statuses, records and the log
  uint64_t first_record = kForever;
  for (size_t request = 0; request < waiting.size(); ++request) {
    const int index = waiting[request];
    world.wait_complete(index, 5000);
    const Shootdown& shootdown = world.shootdowns[index];
    if (shootdown.status_aw_cycle < retime.cycle) {
      env.fail(format("request %u wrote its status vector before SD_TIMEOUT was written", unsigned(shootdown.seq)));
    }
    first_record = std::min(first_record, shootdown.completion_aw_cycle);
    expect_one_timed_out(world, index, kQuietPeer, waiting_hart[request]);
    expect_record(world, index, 0, 1);
  }
  report_figure(test + "_retime_to_first_record", double(first_record - retime.cycle), "cycles");
  if (first_record > retime.cycle + kRecordAfter) {
    env.fail_later(format("first completion record %llu cycles after SD_TIMEOUT was written, expected at most %llu",
                          (unsigned long long)(first_record - retime.cycle), (unsigned long long)kRecordAfter));
  }

  const std::vector<uint64_t> entries = drain_log(world, true);
  if (int(entries.size()) != kLogEntries || count_kind(entries, kLogTimeout) != kLogEntries) {
    env.fail(format("error log held %zu entries, %d of them timeouts, expected %d timeouts", entries.size(),
                    count_kind(entries, kLogTimeout), kLogEntries));
  }
  std::vector<bool> logged(waiting.size(), false);
  for (uint64_t entry : entries) {
    bool matched = false;
    for (size_t request = 0; request < waiting.size(); ++request) {
      const Shootdown& shootdown = world.shootdowns[waiting[request]];
      if ((entry & 0xFFFF) != shootdown.seq || logged[request]) continue;
      matched = true;
      logged[request] = true;
      if (int(entry >> 56 & 0xF) != shootdown.initiator || (entry >> 24 & 0xFF) != (1u << kQuietPeer)) {
        env.fail(format("timeout entry 0x%016llx of request %u, expected hart %d and clusters 0x%02x",
                        (unsigned long long)entry, unsigned(shootdown.seq), shootdown.initiator, 1u << kQuietPeer));
      }
    }
    if (!matched) env.fail(format("log entry 0x%016llx names no waiting request", (unsigned long long)entry));
  }
  if (env.apb().write(kRegErrClear, 1).error) env.fail("ERR_CLEAR write refused");
  const ApbResult cleared = env.apb().read(kRegErrStatus);
  if (cleared.data != 0) env.fail(format("ERR_STATUS 0x%08x after ERR_CLEAR, expected 0", cleared.data));

  // Rest of the first REQ, and no REQ of the 31
  fabric.credit_hold_until[kVcReq] = 0;
  env.run_until([&] { return fabric.track(first, kQuietPeer) != nullptr; }, 2000, "the tail of the first REQ");
  world.shootdowns[first].freed = true;
  const XcFabric::RemoteTrack* sent = fabric.track(first, kQuietPeer);
  if (sent->req_sent >= stalled) env.fail("the first REQ's head left after the credits ran out");
  report_figure(test + "_first_head_to_tail", double(env.cycle() - sent->req_sent), "cycles");
  env.run_until([&] { return fabric.peer(kQuietPeer).reqs_taken >= 1; }, 1000, "the quiet peer to take the REQ");
  env.run(200);
  for (int index : waiting) {
    if (fabric.track(index, kQuietPeer)) {
      env.fail(format("request %u sent its REQ after it timed out", unsigned(world.shootdowns[index].seq)));
    }
  }
  if (fabric.peer(kQuietPeer).reqs_taken != 1) {
    env.fail(format("cluster %d took %d REQs, expected 1", kQuietPeer, fabric.peer(kQuietPeer).reqs_taken));
  }

  // Local request afterwards
  scene.remap(2);
  const int after = ring_checked(world, refuser, world.own_targets(1), actions_of(scene, 2, 1));
  if (after < 0) return;
  world.wait_complete(after, 2000);
  const Shootdown& done = world.shootdowns[after];
  for (int target = 0; target < 8 * 16; ++target) {
    const uint8_t seen = model::status_of(done.status_bytes.data(), target);
    const uint8_t expected = target == int(kClusterHarts * world.cluster) ? model::ST_DONE : 0;
    if (seen != expected) {
      env.fail(format("local request %u: target %d has status %u, expected %u", unsigned(done.seq), target,
                      unsigned(seen), unsigned(expected)));
    }
  }
  expect_record(world, after, 1, 0);
  if (done.seq != uint16_t(world.shootdowns[waiting.back()].seq + 1)) {
    env.fail(format("request after the refusal got sequence %u, expected %u", unsigned(done.seq),
                    unsigned(world.shootdowns[waiting.back()].seq + 1)));
  }
  env.axi().on_read_issue = nullptr;
  if (refused_read) env.fail("the refused doorbell's payload was read");

  // Late ACK on the first REQ's tracker
  fabric.wait_quiet(kLateAckDelay + 4000);
  env.run(20);
  const std::vector<uint64_t> late = drain_log(world);
  if (late.size() != 1 || count_kind(late, kLogBadAck) != 1) {
    env.fail(format("error log holds %zu entries after the late ACK, expected one late-ACK entry", late.size()));
  } else if (int(late[0] >> 17 & 7) != kQuietPeer || (late[0] >> 20 & 3) != kStaleTracker ||
             (late[0] & 0xFFFF) != world.shootdowns[first].seq || int(late[0] >> 16 & 1) != sent->tracker) {
    env.fail(format("late-ACK entry 0x%016llx, expected cluster %d, reason %llu, request %u on tracker %d",
                    (unsigned long long)late[0], kQuietPeer, (unsigned long long)kStaleTracker,
                    unsigned(world.shootdowns[first].seq), sent->tracker));
  }
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================

TB_TEST(xc_timeout_req_held) { held_req(env, "xc_timeout_req_held", 1500, false); }

TB_TEST(xc_timeout_req_held_long) { held_req(env, "xc_timeout_req_held_long", 5000, true); }

TB_TEST(xc_timeout_table_full) { table_full(env, "xc_timeout_table_full"); }
