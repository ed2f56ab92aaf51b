// =============================================================================
// tb_xc.cpp : inter-cluster link and peer-cluster models
// =============================================================================

#include "tb_xc.h"

#include <algorithm>

#include "tb_apb.h"
#include "tb_world.h"

namespace tb {

namespace {

// Cycles within which two arrivals, or an arrival and the timer, may be taken in either order
constexpr uint64_t kRaceMargin = 8;

uint64_t field(uint64_t word, int lsb, int width) { return (word >> lsb) & ((1ull << width) - 1); }

const char* type_name(int type) {
  switch (type) {
    case kXcReq: return "REQ";
    case kXcAck: return "ACK";
    case kXcHello: return "HELLO";
    case kXcHelloAck: return "HELLO_ACK";
    default: return "?";
  }
}

// Fields that each kind of action uses; the rest may travel as anything
bool same_action(const model::Action& a, const model::Action& b) {
  if (a.kind != b.kind) return false;
  switch (static_cast<model::SdKind>(a.kind)) {
    case model::SdKind::Addr:
      return a.scope_vs == b.scope_vs && a.use_asid == b.use_asid && a.pages == b.pages &&
             (a.address >> 12) == (b.address >> 12) && (!a.use_asid || a.asid == b.asid) &&
             (!a.scope_vs || a.vmid == b.vmid);
    case model::SdKind::Asid:
      return a.scope_vs == b.scope_vs && a.asid == b.asid && (!a.scope_vs || a.vmid == b.vmid);
    case model::SdKind::Gpa:
      return a.every == b.every && a.pages == b.pages && (a.address >> 12) == (b.address >> 12) &&
             (a.every || a.vmid == b.vmid);
    case model::SdKind::Vmid:
      return a.vmid == b.vmid;
    case model::SdKind::All:
      return a.every == b.every && (a.every || (a.scope_vs == b.scope_vs && (!a.scope_vs || a.vmid == b.vmid)));
  }
  return false;
}

uint32_t cluster_harts(const model::TargetMask& targets, int cluster) {
  uint32_t harts = 0;
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (model::target_bit(targets, kClusterHarts * cluster + hart)) harts |= 1u << hart;
  }
  return harts;
}

}  // namespace

// =============================================================================
// Messages
// =============================================================================

std::vector<uint64_t> XcMessage::flits() const {
  uint64_t head = uint64_t(type) | uint64_t(src) << 4 | uint64_t(dst) << 7;
  if (type == kXcReq || type == kXcAck) head |= uint64_t(tracker) << 10 | uint64_t(seq) << 11;
  if (type == kXcReq) head |= uint64_t(actions.size()) << 27 | uint64_t(origin) << 31 | uint64_t(harts) << 35;
  if (type == kXcAck) head |= uint64_t(status) << 27;
  if (type == kXcHello || type == kXcHelloAck) head |= uint64_t(generation & 0xF) << 11;

  std::vector<uint64_t> out{head};
  for (const model::Action& action : actions) {
    uint8_t bytes[16];
    model::encode_action(action, bytes);
    uint64_t low = 0;
    uint64_t high = 0;
    for (int byte = 0; byte < 8; ++byte) {
      low |= uint64_t(bytes[byte]) << (8 * byte);
      high |= uint64_t(bytes[byte + 8]) << (8 * byte);
    }
    out.push_back(low);
    out.push_back(high);
  }
  return out;
}

std::string XcMessage::describe() const {
  std::string text = format("%s %d->%d", type_name(type), src, dst);
  if (type == kXcReq || type == kXcAck) text += format(" tracker %d seq %u", tracker, unsigned(seq));
  if (type == kXcReq) text += format(" harts 0x%04x origin %d actions %zu", harts, origin, actions.size());
  if (type == kXcAck) text += format(" status 0x%08x", status);
  if (type == kXcHello || type == kXcHelloAck) text += format(" generation %d", generation);
  return text;
}

bool decode_head(uint64_t head, XcMessage& message, std::string& reason) {
  message = XcMessage();
  message.type = static_cast<int>(field(head, 0, 4));
  message.src = static_cast<int>(field(head, 4, 3));
  message.dst = static_cast<int>(field(head, 7, 3));
  uint64_t used = 0x3FF;
  switch (message.type) {
    case kXcReq: {
      message.tracker = static_cast<int>(field(head, 10, 1));
      message.seq = static_cast<uint16_t>(field(head, 11, 16));
      const int count = static_cast<int>(field(head, 27, 4));
      message.origin = static_cast<int>(field(head, 31, 4));
      message.harts = static_cast<uint32_t>(field(head, 35, 16));
      message.actions.resize(count < 1 || count > 8 ? 0 : count);
      used = (1ull << 51) - 1;
      if (count < 1 || count > 8) reason = format("REQ action count %d", count);
      break;
    }
    case kXcAck:
      message.tracker = static_cast<int>(field(head, 10, 1));
      message.seq = static_cast<uint16_t>(field(head, 11, 16));
      message.status = static_cast<uint32_t>(field(head, 27, 32));
      used = (1ull << 59) - 1;
      break;
    case kXcHello:
    case kXcHelloAck:
      message.generation = static_cast<int>(field(head, 11, 4));
      used = (1ull << 15) - 1;
      break;
    default:
      reason = format("message type %d", message.type);
  }
  if (reason.empty() && (head & ~used) != 0) {
    reason = format("%s head 0x%016llx has bits set outside its fields", type_name(message.type),
                    (unsigned long long)head);
  }
  return reason.empty();
}

// =============================================================================
// Peer
// =============================================================================

int XcPeer::busy_contexts() const {
  int count = 0;
  for (const Context& context : contexts) count += context.busy;
  return count;
}

int XcPeer::outstanding() const {
  int count = static_cast<int>(waiting.size());
  for (int index : tracker_request) count += index >= 0;
  return count;
}

// =============================================================================
// Fabric setup
// =============================================================================

XcFabric& XcFabric::create(Env& env) {
  auto fabric = std::make_shared<XcFabric>(env);
  XcFabric* raw = fabric.get();
  env.samplers.push_back([fabric] { fabric->sample(); });
  env.monitors.push_back([raw] { raw->drive(); });
  return *raw;
}

XcFabric::XcFabric(Env& environment) : env(environment) {
  cluster = environment.dut().cluster_id_i & 7;
  for (int index = 0; index < kClusters; ++index) peers_[index].cluster = index;
}

void XcFabric::bind(World& target) {
  world = &target;
  world->before_completion = [this](Shootdown& shootdown) { before_completion(shootdown); };
  env.final_checks.push_back([this] {
    wait_quiet();
    if (flit_gaps != 0) {
      env.fail(format("DUT left %llu cycles empty inside its REQs with a credit free",
                      (unsigned long long)flit_gaps));
    }
    for (int index = 0; index < kClusters; ++index) {
      if (!present(index)) continue;
      const XcPeer& peer = peers_[index];
      if (peer.dut_hellos < 1) env.fail(format("cluster %d received no HELLO since the DUT's reset", index));
      for (const PeerRequest& request : peer.requests) {
        if (!request.acked && !request.dropped) {
          env.fail(format("request %u of cluster %d never acknowledged", unsigned(request.seq), index));
        }
      }
    }
  });
}

void XcFabric::configure(int index, const PeerConfig& cfg) { peers_[index].cfg = cfg; }

void XcFabric::set_timeout(uint32_t cycles) {
  if (env.apb().write(kRegSdTimeout, cycles).error) env.fail("SD_TIMEOUT write refused");
  timeout = cycles;
}

uint64_t XcFabric::latency() { return env.random(latency_min, latency_max); }

int XcFabric::bad_acks() const {
  int count = 0;
  for (const XcPeer& peer : peers_) count += peer.bad_acks;
  return count;
}

const XcFabric::RemoteTrack* XcFabric::track(int shootdown, int index) const {
  auto found = tracks_.find({shootdown, index});
  return found == tracks_.end() ? nullptr : &found->second;
}

int XcFabric::hellos_to_dut_from(int index, uint64_t since) const {
  int count = 0;
  for (const HelloSeen& hello : hellos_to_dut) count += hello.src == index && hello.cycle >= since;
  return count;
}

// SD_TIMEOUT as it was when the request's first REQ left, so that a test may change it later
uint64_t XcFabric::deadline(int shootdown) const {
  if (shootdown < 0) return ~uint64_t(0);
  auto found = deadlines_.find(shootdown);
  const uint64_t cycles = found != deadlines_.end() ? found->second : timeout;
  return cycles == 0 ? ~uint64_t(0) : world->shootdowns[shootdown].doorbell_cycle + cycles;
}

// =============================================================================
// Peer requests and resets
// =============================================================================

int XcFabric::issue(int index, uint32_t harts, const std::vector<model::Action>& actions, int origin) {
  XcPeer& peer = peers_[index];
  PeerRequest request;
  request.harts = harts;
  request.actions = actions;
  request.origin = origin;
  request.life = peer.resets;
  peer.requests.push_back(request);
  peer.waiting.push_back(static_cast<int>(peer.requests.size() - 1));
  return static_cast<int>(peer.requests.size() - 1);
}

void XcFabric::inject_raw(int index, int vc, const std::vector<uint64_t>& flits, const std::vector<uint8_t>& marks) {
  XcMessage message;
  message.raw = true;
  message.raw_vc = vc;
  message.raw_flits = flits;
  message.raw_marks = marks;
  message.injected = true;
  emit(peers_[index], message);
}

void XcFabric::reset_peer(int index) {
  XcPeer& peer = peers_[index];
  ++peer.resets;
  peer.generation = (peer.generation + 1) % kGenerations;
  for (XcPeer::Context& context : peer.contexts) context = XcPeer::Context();
  peer.blocked = false;
  for (int& request : peer.tracker_request) {
    if (request >= 0) peer.requests[request].dropped = true;
    request = -1;
  }
  for (int request : peer.waiting) peer.requests[request].dropped = true;
  peer.waiting.clear();

  // Sequence numbers restart in a range of their own, so that an ACK for a dropped request is told apart
  peer.next_seq = static_cast<uint16_t>(1 + 0x100 * peer.resets);
  peer.own_hello_pending = false;
  peer.hello_queued = peer.cfg.kind != PeerKind::Silent;
  peer.answer_owed = -1;
  peer.reset_cycle = env.cycle();

  // Flits toward a cluster in reset are dropped
  toward_peer_[kVcReq][index].clear();
  toward_peer_[kVcAck][index].clear();
  if (env.options.verbose) env.note(format("cluster %d resets, generation %d", index, peer.generation));
}

// The cold reset is chip-wide: every peer and the fabric start again with the DUT
void XcFabric::chip_reset() {
  for (int index = 0; index < kClusters; ++index) {
    XcPeer& peer = peers_[index];
    if (env.cycle() > 0) reset_peer(index);
    peer.generation = 0;
    peer.hello_queued = false;
    peer.answered = -1;
    peer.generations_sent = 0;
    for (int vc = 0; vc < 2; ++vc) {
      toward_dut_[vc][index].clear();
      toward_peer_[vc][index].clear();
    }
  }
  hellos_to_dut.clear();
}

// =============================================================================
// Handshake and quiescence
// =============================================================================

bool XcFabric::handshake_done() const {
  for (int index = 0; index < kClusters; ++index) {
    if (!present(index)) continue;
    const XcPeer& peer = peers_[index];
    if (peer.cfg.kind == PeerKind::Silent) continue;
    if (peer.answered != dut_generation_ || !answer_taken_[index] || !peer.ready()) return false;
  }
  return true;
}

void XcFabric::wait_handshake(uint64_t limit) {
  env.run_until([this] { return handshake_done(); }, limit, "HELLO exchange with every peer");
  env.run(kRaceMargin);
}

bool XcFabric::quiet() const {
  for (int index = 0; index < kClusters; ++index) {
    for (int vc = 0; vc < 2; ++vc) {
      if (!toward_peer_[vc][index].empty() || !toward_dut_[vc][index].empty()) return false;
    }
    const XcPeer& peer = peers_[index];
    if (!present(index)) continue;
    if (peer.outstanding() != 0 || peer.hello_queued || peer.answer_owed >= 0) return false;
    for (const XcPeer::Context& context : peer.contexts) {
      if (context.busy && context.ack_at != 0) return false;
    }
  }
  for (int vc = 0; vc < 2; ++vc) {
    if (current_[vc].active || !credit_due_[vc].empty() || assembly_[vc].open) return false;
    if (tx_credits_[vc] != kLinkBuffer || rx_credits_[vc] != kLinkBuffer) return false;
  }
  return true;
}

void XcFabric::wait_quiet(uint64_t limit) {
  env.run_until([this] { return quiet(); }, limit, "inter-cluster traffic to drain");
}

// =============================================================================
// Link, before the clock edge: the DUT's flits and credits
// =============================================================================

void XcFabric::reset_port() {
  for (int vc = 0; vc < 2; ++vc) {
    tx_credits_[vc] = kLinkBuffer;
    rx_credits_[vc] = kLinkBuffer;
    credit_due_[vc].clear();
    pulse_cycles_[vc].clear();
    assembly_[vc] = Assembly();
    current_[vc] = Current();

    // Flits reaching the port during the reset are dropped; those still in transit arrive after it
    const uint64_t now = env.cycle();
    for (auto& queue : toward_dut_[vc]) {
      while (!queue.empty() && queue.front().ready <= now) queue.pop_front();
    }

    // A message cut by the reset is dropped by its receiver; whole ones are delivered
    for (auto& queue : toward_peer_[vc]) {
      queue.erase(std::remove_if(queue.begin(), queue.end(), [](const XcMessage& message) { return !message.complete; }),
                  queue.end());
    }
  }
  timeout = 0x10000;
  dut_reset_cycle = env.cycle();
  late_acks = 0;
  late_acks_unsure = 0;
  for (int index = 0; index < kClusters; ++index) {
    answer_taken_[index] = false;
    hellos_before_answer_[index] = 0;
    any_req_seq_[index] = false;
    XcPeer& peer = peers_[index];
    peer.dut_hellos = 0;
    peer.dut_hello_cycles.clear();

    // The DUT forgot these requests; the peer learns it from the HELLO
    for (int request : peer.tracker_request) {
      if (request >= 0) peer.requests[request].model_id = -1;
    }
  }
  was_in_reset_ = true;
}

void XcFabric::sample() {
  Vpt_top& dut = env.dut();
  if (env.in_reset() || env.reset_release_cycles() > 0) {
    if (env.cycle() > 0 && dut.xc_tx_valid_o) env.fail_later("xc_tx_valid_o high during reset");
    if (env.in_reset()) {
      if (!dut.cold_rst_ni && !cold_) {
        cold_ = true;
        chip_reset();
      }
      reset_port();
    }
    return;
  }
  const uint64_t now = env.cycle();

  // Credits returned by the DUT's receiver
  for (int vc = 0; vc < 2; ++vc) {
    if (!(dut.xc_rx_credit_o >> vc & 1)) continue;
    if (rx_credits_[vc] >= kLinkBuffer) {
      env.fail(format("DUT returned a credit of VC %d with all %d flits free", vc, kLinkBuffer));
    }
    ++rx_credits_[vc];
  }

  // Inside a REQ the next flit follows in every cycle that has a credit, unless an ACK flit takes
  // the link. A returned credit is usable two cycles after its pulse, so pulses of the last three
  // cycles are left out.
  const bool valid = dut.xc_tx_valid_o;
  const int vc = dut.xc_tx_vc_o & 1;
  for (int lane = 0; lane < 2; ++lane) {
    auto& pulses = pulse_cycles_[lane];
    while (!pulses.empty() && pulses.front() + 3 <= now) pulses.pop_front();
    const bool usable = tx_credits_[lane] - int(pulses.size()) > 0;
    const bool taken = valid && (vc == lane || lane == kVcReq);
    if (assembly_[lane].open && usable && !taken) ++flit_gaps;
  }
  if (!valid) return;
  if (vc == kVcAck && assembly_[kVcReq].open) ++acks_inside_reqs;
  dut_flit(vc, dut.xc_tx_flit_o, dut.xc_tx_head_o & 1, dut.xc_tx_tail_o & 1);
}

void XcFabric::dut_flit(int vc, uint64_t flit, bool head, bool tail) {
  const uint64_t now = env.cycle();
  if (tx_credits_[vc] == 0) env.fail(format("DUT sent a flit on VC %d without a credit", vc));
  --tx_credits_[vc];

  Assembly& assembly = assembly_[vc];
  if (head) {
    if (assembly.open) env.fail(format("DUT sent a head flit on VC %d inside a message", vc));
    assembly.open = true;
    assembly.first_cycle = now;
    assembly.serial = next_serial_++;
    assembly.flits.clear();
  } else if (!assembly.open) {
    env.fail(format("DUT sent a flit without a head on VC %d: 0x%016llx", vc, (unsigned long long)flit));
  }
  assembly.flits.push_back(flit);

  XcMessage message;
  std::string reason;
  if (!decode_head(assembly.flits.front(), message, reason)) env.fail("DUT sent a malformed head: " + reason);
  if (message.vc() != vc) env.fail(format("DUT sent %s on VC %d", type_name(message.type), vc));
  message.sent = assembly.first_cycle;
  message.serial = assembly.serial;

  // The head enters the fabric at once, so that a peer can hold the REQ channel at it
  if (head) {
    if (message.src != cluster) env.fail("DUT sent a message with a wrong source: " + message.describe());
    if (message.dst == cluster) env.fail("DUT sent a message to its own cluster: " + message.describe());
    if (message.type == kXcReq && !answer_taken_[message.dst]) {
      env.fail(format("DUT sent a REQ to cluster %d before the HELLO_ACK of its generation %d: ", message.dst,
                      dut_generation_) + message.describe());
    }
    assembly.dst = message.dst;
    message.complete = false;
    auto& queue = toward_peer_[vc][message.dst];
    message.ready = now + latency();
    if (!queue.empty()) message.ready = std::max(message.ready, queue.back().ready);
    queue.push_back(message);
  }

  CreditDue credit;
  credit.due = now + env.random(credit_delay_min, credit_delay_max);
  if (!credit_due_[vc].empty()) credit.due = std::max(credit.due, credit_due_[vc].back().due);
  credit.dst = assembly.dst;
  credit.serial = assembly.serial;
  credit_due_[vc].push_back(credit);

  const size_t length = 1 + 2 * message.actions.size();
  if (assembly.flits.size() < length) {
    if (tail) env.fail(format("DUT marked flit %zu of a %zu-flit %s as the tail", assembly.flits.size(), length,
                              type_name(message.type)));
    return;
  }
  if (!tail) env.fail(format("DUT sent no tail on the last flit of %s", type_name(message.type)));
  for (size_t action = 0; action < message.actions.size(); ++action) {
    uint8_t bytes[16];
    for (int byte = 0; byte < 8; ++byte) {
      bytes[byte] = static_cast<uint8_t>(assembly.flits[1 + 2 * action] >> (8 * byte));
      bytes[byte + 8] = static_cast<uint8_t>(assembly.flits[2 + 2 * action] >> (8 * byte));
    }
    message.actions[action] = model::decode_action(bytes);
  }
  last_message_cycles = now + 1 - assembly.first_cycle;
  assembly.open = false;
  from_dut(message);
}

void XcFabric::check_request(XcPeer& peer, const XcMessage& message, int& shootdown) {
  shootdown = -1;
  for (int index = static_cast<int>(world->shootdowns.size()) - 1; index >= 0; --index) {
    const Shootdown& candidate = world->shootdowns[index];
    if (!candidate.abandoned && candidate.seq == message.seq) {
      shootdown = index;
      break;
    }
  }
  if (shootdown < 0) env.fail("DUT sent a REQ of no request: " + message.describe());

  // A REQ on the link pipeline may cross the ACK or timeout that completes its request
  const Shootdown& request = world->shootdowns[shootdown];
  if (request.status_written && message.sent > request.status_aw_cycle + 2 * kRaceMargin) {
    env.fail("DUT sent a REQ after its request completed: " + message.describe());
  }
  const uint32_t harts = cluster_harts(request.request.targets, peer.cluster);
  if (message.harts != harts) {
    env.fail(format("REQ names harts 0x%04x, expected 0x%04x: ", message.harts, harts) + message.describe());
  }
  if (message.origin != request.initiator) {
    env.fail(format("REQ names hart %d as initiator, expected %d", message.origin, request.initiator));
  }

  std::vector<model::Action> expected;
  if (request.request.payload_error) {
    model::Action all;
    all.kind = static_cast<uint8_t>(model::SdKind::All);
    all.every = true;
    expected.push_back(all);
  } else {
    for (const model::Action& action : request.request.actions) {
      expected.push_back(model::executed_action(action, world->build));
    }
  }
  if (expected.size() != message.actions.size()) {
    env.fail(format("REQ carries %zu actions, expected %zu", message.actions.size(), expected.size()));
  }
  for (size_t action = 0; action < expected.size(); ++action) {
    if (!same_action(expected[action], message.actions[action])) {
      env.fail(format("REQ action %zu differs from the payload's (kind %u, expected %u)", action,
                      unsigned(message.actions[action].kind), unsigned(expected[action].kind)));
    }
  }
}

void XcFabric::from_dut(XcMessage& message) {
  if (env.options.verbose) env.note("link: DUT sent " + message.describe());
  XcPeer& peer = peers_[message.dst];

  if (message.type == kXcReq) {
    ++dut_reqs;
    if (!world) env.fail("DUT sent a REQ before any request was rung");
    check_request(peer, message, message.shootdown);
    RemoteTrack& track = tracks_[{message.shootdown, message.dst}];
    if (track.sends > 0) {
      // Each copy follows a HELLO of the destination, on the tracker of the first, and never
      // after the ACK that resolved its request
      const int hellos = hellos_to_dut_from(message.dst, dut_reset_cycle);
      if (track.tracker != message.tracker || track.sends > hellos) {
        env.fail(format("DUT sent REQ copy %d of one request, with %d HELLOs of cluster %d since its reset: ",
                        track.sends + 1, hellos, message.dst) + message.describe());
      }
      if (track.ack_delivered != 0 && message.sent > track.ack_delivered + 2 * kRaceMargin) {
        env.fail(format("DUT sent a REQ again %llu cycles after the ACK that resolved it: ",
                        (unsigned long long)(message.sent - track.ack_delivered)) + message.describe());
      }
      ++resent_reqs;
    } else {
      // First REQs reach one destination in doorbell order
      if (any_req_seq_[message.dst]) {
        const uint16_t step = static_cast<uint16_t>(message.seq - last_req_seq_[message.dst]);
        if (step == 0 || step >= 0x8000) {
          env.fail(format("REQ %u to cluster %d follows REQ %u", unsigned(message.seq), message.dst,
                          unsigned(last_req_seq_[message.dst])));
        }
      }
      any_req_seq_[message.dst] = true;
      last_req_seq_[message.dst] = message.seq;
    }
    if (track.sends == 0) deadlines_[message.shootdown] = timeout;
    ++track.sends;
    track.req_sent = message.sent;
    track.tracker = message.tracker;
  }

  if (message.type == kXcHello) {
    if (message.generation != dut_generation_) {
      env.fail(format("DUT sent HELLO of generation %d, expected %d", message.generation, dut_generation_));
    }
    ++peer.dut_hellos;
    peer.dut_hello_cycles.push_back(message.sent);
    if (peer.dut_hellos > 1 + hellos_before_answer_[message.dst]) {
      env.fail(format("DUT sent HELLO %d to cluster %d, which sent it %d HELLOs before its HELLO_ACK", peer.dut_hellos,
                      message.dst, hellos_before_answer_[message.dst]));
    }
  }

  if (message.type == kXcHelloAck) {
    bool asked = false;
    for (const HelloSeen& hello : hellos_to_dut) {
      asked = asked || (hello.src == message.dst && hello.cycle >= dut_reset_cycle &&
                        hello.generation == message.generation);
    }
    if (!asked) {
      env.fail(format("DUT sent HELLO_ACK of generation %d to cluster %d, which sent it no such HELLO",
                      message.generation, message.dst));
    }
  }
  if (message.type == kXcAck) ++dut_acks;

  // The rest of the message joins its head, unless the destination reset meanwhile
  for (XcMessage& queued : toward_peer_[message.vc()][message.dst]) {
    if (queued.serial != message.serial) continue;
    const uint64_t ready = queued.ready;
    queued = message;
    queued.ready = ready;
    queued.complete = true;
  }
}

// =============================================================================
// Link, after the clock edge: peers, credits and the DUT's receive link
// =============================================================================

void XcFabric::after_release() {
  if (cold_) {
    cold_ = false;
    dut_generation_ = 1;

    // Every cluster leaves the cold reset with the DUT and says HELLO
    for (int index = 0; index < kClusters; ++index) {
      XcPeer& peer = peers_[index];
      if (!present(index) || peer.cfg.kind == PeerKind::Silent) continue;
      peer.generation = 1;
      peer.hello_queued = true;
    }
  } else {
    dut_generation_ = (dut_generation_ + 1) % kGenerations;
  }
}

// A REQ-channel credit of a flit toward a peer whose REQ channel is held comes back only while the
// peer's receive buffer has room, so that the DUT stalls inside its message as on a real link
bool XcFabric::credit_free(int vc) {
  const CreditDue& credit = credit_due_[vc].front();
  if (vc != kVcReq) return true;
  XcPeer& peer = peers_[credit.dst];
  if (!peer.blocked || credit.serial < peer.blocked_serial) return true;
  if (peer.absorbed >= kLinkBuffer) return false;
  ++peer.absorbed;
  return true;
}

void XcFabric::drive() {
  Vpt_top& dut = env.dut();
  dut.xc_tx_credit_i = 0;
  dut.xc_rx_valid_i = 0;
  dut.xc_rx_head_i = 0;
  dut.xc_rx_tail_i = 0;
  dut.xc_rx_vc_i = 0;
  dut.xc_rx_flit_i = 0;
  const bool held = env.in_reset() || env.reset_release_cycles() > 0;
  if (!held && was_in_reset_) {
    was_in_reset_ = false;
    after_release();
  }
  const uint64_t now = env.cycle();

  // Transmit credits back to the DUT
  for (int vc = 0; vc < 2 && !held; ++vc) {
    if (!credit_due_[vc].empty() && credit_due_[vc].front().due <= now && credit_hold_until[vc] <= now &&
        credit_free(vc)) {
      credit_due_[vc].pop_front();
      ++tx_credits_[vc];
      pulse_cycles_[vc].push_back(now);
      dut.xc_tx_credit_i |= 1u << vc;
    }
  }

  // Messages reach the peers, then the peers act. They run on while the DUT is in a cluster reset,
  // and what they send it meanwhile is dropped.
  if (cold_ && held) return;
  for (int index = 0; index < kClusters; ++index) {
    if (present(index)) peer_intake(peers_[index]);
  }
  for (int index = 0; index < kClusters; ++index) {
    if (present(index)) tick_peer(peers_[index]);
  }
  if (held) return;

  // Next message of each VC, taken whole from one source
  for (int vc = 0; vc < 2; ++vc) {
    Current& current = current_[vc];
    if (current.active) continue;
    int sources[kClusters];
    int count = 0;
    for (int index = 0; index < kClusters; ++index) {
      const auto& queue = toward_dut_[vc][index];
      if (!queue.empty() && queue.front().ready <= now) sources[count++] = index;
    }
    if (count == 0) continue;
    auto& queue = toward_dut_[vc][sources[env.random(0, count - 1)]];
    current.message = std::move(queue.front());
    queue.pop_front();
    current.flits = current.message.raw ? current.message.raw_flits : current.message.flits();
    current.next = 0;
    current.active = true;
  }

  // One flit toward the DUT, on a VC with a credit; ACK flits may come between the flits of a REQ
  const bool req_ready = current_[kVcReq].active && rx_credits_[kVcReq] > 0 && rx_hold_until[kVcReq] <= now;
  const bool ack_ready = current_[kVcAck].active && rx_credits_[kVcAck] > 0 && rx_hold_until[kVcAck] <= now;
  if ((!req_ready && !ack_ready) || env.chance(rx_gap)) return;
  const int vc = !req_ready ? kVcAck : !ack_ready ? kVcReq : env.chance(ack_first) ? kVcAck : kVcReq;
  Current& current = current_[vc];
  const size_t flit = current.next++;
  --rx_credits_[vc];
  if (vc == kVcAck && current_[kVcReq].active && current_[kVcReq].next > 0) ++acks_into_reqs;
  dut.xc_rx_valid_i = 1;
  dut.xc_rx_vc_i = vc;
  dut.xc_rx_flit_i = current.flits[flit];
  const bool last = flit + 1 == current.flits.size();
  dut.xc_rx_head_i = current.message.raw ? (current.message.raw_marks[flit] & 1) : flit == 0;
  dut.xc_rx_tail_i = current.message.raw ? (current.message.raw_marks[flit] >> 1 & 1) : last;
  if (flit == 0 && !current.message.raw) {
    current.message.delivered = now + 1;
    delivered_to_dut(current.message);
  }
  if (current.next == current.flits.size()) current.active = false;
}

void XcFabric::delivered_to_dut(XcMessage& message) {
  if (env.options.verbose) env.note("link: DUT takes " + message.describe());
  const int source = message.src;
  switch (message.type) {
    case kXcHello:
      hellos_to_dut.push_back({message.delivered, source, message.generation});
      if (!answer_taken_[source]) ++hellos_before_answer_[source];
      break;

    case kXcHelloAck:
      if (message.generation == dut_generation_) {
        if (!answer_taken_[source]) answer_cycle_[source] = message.delivered;
        answer_taken_[source] = true;
      } else {
        ++stale_answers_to_dut;
      }
      break;

    case kXcAck: {
      // An ACK before the HELLO_ACK, a second one, a faulty one or one after the request
      // completed is dropped and logged; one near the timeout may go either way
      if (!answer_taken_[source] || message.injected || message.shootdown < 0 ||
          world->shootdowns[message.shootdown].abandoned) {
        ++late_acks;
        break;
      }
      RemoteTrack& track = tracks_[{message.shootdown, source}];
      if (track.ack_seen == 0) track.ack_seen = message.delivered;
      const Shootdown& request = world->shootdowns[message.shootdown];
      if (track.ack_delivered != 0 || (request.status_written && request.status_aw_cycle < message.delivered)) {
        ++late_acks;
        break;
      }
      if (message.delivered + kRaceMargin >= deadline(message.shootdown)) ++late_acks_unsure;
      track.ack_delivered = message.delivered;
      track.status = message.status;
      break;
    }
    default:
      break;
  }
}

void XcFabric::emit(XcPeer& peer, XcMessage message, uint64_t delay) {
  message.src = peer.cluster;
  message.dst = cluster;
  message.sent = env.cycle();
  if (message.type == kXcHello) delay += peer.cfg.hello_latency;
  if (message.type == kXcAck) delay += peer.cfg.ack_latency;
  if (message.type == kXcHelloAck) delay += peer.cfg.hello_ack_latency;
  if (message.type == kXcReq) delay += peer.cfg.req_latency;
  message.ready = env.cycle() + latency() + delay;
  auto& queue = toward_dut_[message.vc()][peer.cluster];
  if (!queue.empty()) message.ready = std::max(message.ready, queue.back().ready);
  if (env.options.verbose) env.note("link: peer sends " + message.describe());
  queue.push_back(std::move(message));
}

// =============================================================================
// Peer behaviour
// =============================================================================

// ACKs are taken as they come. REQ-channel messages are taken in order, and a REQ whose context
// is in use holds the channel until the context is free.
void XcFabric::peer_intake(XcPeer& peer) {
  const uint64_t now = env.cycle();
  auto& acks = toward_peer_[kVcAck][peer.cluster];
  while (!acks.empty() && acks.front().ready <= now && acks.front().complete) {
    XcMessage message = std::move(acks.front());
    acks.pop_front();
    message.delivered = now;
    deliver_to_peer(peer, message);
  }

  auto& reqs = toward_peer_[kVcReq][peer.cluster];
  while (!reqs.empty() && reqs.front().ready <= now) {
    XcMessage& front = reqs.front();
    if (front.type == kXcReq && peer.contexts[front.tracker].busy) {
      if (!peer.blocked || peer.blocked_serial != front.serial) {
        // Only after the peer's reset, behind a copy of the request or the REQ of a timed-out one
        const XcPeer::Context& held = peer.contexts[front.tracker];
        const bool after_reset = peer.resets > 0 && held.req.delivered >= peer.reset_cycle;
        const RemoteTrack* sent = track(held.shootdown, peer.cluster);
        const bool copy = held.req.seq == front.seq || (sent && sent->sends > 1);
        const bool timed_out = world && held.shootdown >= 0 && world->shootdowns[held.shootdown].status_written &&
                               now + kRaceMargin >= deadline(held.shootdown);
        if (!after_reset || !(copy || timed_out)) {
          env.fail(format("DUT sent a REQ onto tracker %d of cluster %d, which holds REQ %u: ", front.tracker,
                          peer.cluster, unsigned(held.req.seq)) + front.describe());
        }
        peer.blocked = true;
        peer.blocked_serial = front.serial;
        peer.absorbed = 0;
        ++peer.reqs_waited;
      }
      return;
    }
    peer.blocked = false;
    if (!front.complete) return;
    XcMessage message = std::move(front);
    reqs.pop_front();
    message.delivered = now;
    deliver_to_peer(peer, message);
  }
  peer.blocked = false;
}

void XcFabric::deliver_to_peer(XcPeer& peer, XcMessage& message) {
  if (env.options.verbose) env.note(format("link: cluster %d takes ", peer.cluster) + message.describe());
  switch (message.type) {
    case kXcHello:
      handle_dut_hello(peer, message);
      break;

    case kXcHelloAck:
      if (!(peer.generations_sent >> message.generation & 1)) {
        env.fail(format("DUT sent HELLO_ACK of generation %d to cluster %d, which never sent that generation",
                        message.generation, peer.cluster));
      }
      if (message.generation == peer.generation && peer.own_hello_pending) {
        peer.own_hello_pending = false;
      } else {
        ++peer.stale_answers;
      }
      break;

    case kXcReq:
      take_dut_req(peer, message);
      break;

    case kXcAck: {
      if (!peer.ready()) {
        ++peer.acks_ignored;
        break;
      }
      const int index = peer.tracker_request[message.tracker];
      if (index >= 0 && peer.requests[index].seq == message.seq) {
        PeerRequest& request = peer.requests[index];
        request.acked = env.cycle();
        request.status = message.status;
        request.resend = false;
        peer.tracker_request[message.tracker] = -1;
        if (request.model_id >= 0) {
          const model::CheckResult result = world->model->note_remote_ack(request.model_id, message.status);
          if (!result.ok) {
            env.fail(format("ACK of cluster %d's request %u: ", peer.cluster, unsigned(request.seq)) +
                     result.message);
          }
        }
        break;
      }

      auto extra = std::find(peer.extra_acks.begin(), peer.extra_acks.end(),
                             std::make_pair(message.tracker, message.seq));
      if (extra != peer.extra_acks.end()) {
        peer.extra_acks.erase(extra);
        break;
      }

      // A request of this life sent again after the DUT's HELLO may be acknowledged twice
      bool copy = false;
      for (const PeerRequest& request : peer.requests) {
        copy = copy || (request.copies > 1 && request.acked && request.life == peer.resets &&
                        request.tracker == message.tracker && request.seq == message.seq);
      }
      if (!copy) {
        env.fail(format("DUT sent cluster %d, after the HELLO_ACK of its generation %d, an ACK that matches none "
                        "of its requests: ", peer.cluster, peer.generation) + message.describe());
      }
      ++peer.acks_ignored;
      break;
    }

    default:
      env.fail("DUT sent " + message.describe());
  }
}

void XcFabric::handle_dut_hello(XcPeer& peer, const XcMessage& message) {
  if (peer.cfg.kind == PeerKind::Silent) return;

  // Contexts not yet dispatched are dropped; dispatched ones finish without their ACK
  for (XcPeer::Context& context : peer.contexts) {
    if (!context.busy || context.suppressed) continue;
    if (env.chance(peer.cfg.undispatched)) {
      context.busy = false;
    } else {
      context.suppressed = true;
    }
  }
  peer.answer_owed = message.generation;

  // Own requests waiting for an ACK are sent again, and the own HELLO too if still unanswered
  for (int request : peer.tracker_request) {
    if (request >= 0) peer.requests[request].resend = true;
  }
  if (peer.own_hello_pending) {
    XcMessage hello;
    hello.type = kXcHello;
    hello.generation = peer.generation;
    emit(peer, hello);
    ++peer.hellos_sent;
  }
}

void XcFabric::take_dut_req(XcPeer& peer, XcMessage& message) {
  if (message.sent < dut_reset_cycle) ++reqs_across_reset;
  XcPeer::Context& context = peer.contexts[message.tracker];
  context = XcPeer::Context();
  context.busy = true;
  context.req = message;
  context.shootdown = message.shootdown;
  context.ack_at = peer.cfg.kind == PeerKind::Silent
                       ? 0
                       : env.cycle() + env.random(peer.cfg.ack_delay_min, peer.cfg.ack_delay_max);
  ++peer.reqs_taken;
  for (const XcPeer::Context& other : peer.contexts) {
    if (&other != &context && other.busy && other.req.seq == message.seq && other.shootdown == message.shootdown) {
      env.fail("DUT sent one request on both trackers: " + message.describe());
    }
  }
  if (message.shootdown >= 0) {
    RemoteTrack& track = tracks_[{message.shootdown, peer.cluster}];
    if (track.applied != 0 && track.applied >= peer.reset_cycle) ++peer.reqs_applied_twice;
    track.applied = env.cycle();
  }
  max_per_destination = std::max(max_per_destination, peer.busy_contexts());
}

void XcFabric::send_ack(XcPeer& peer, int tracker) {
  XcPeer::Context& context = peer.contexts[tracker];
  const PeerConfig& cfg = peer.cfg;

  XcMessage ack;
  ack.type = kXcAck;
  ack.tracker = tracker;
  ack.seq = context.req.seq;
  ack.status = model::ack_status_word(context.req.harts, cfg.online);
  ack.shootdown = context.shootdown;

  // A wrong sequence number with every hart skipped, so that taking it would show in the statuses
  if (env.chance(cfg.wrong_seq_rate)) {
    XcMessage wrong = ack;
    wrong.seq = static_cast<uint16_t>(ack.seq ^ 0x8000);
    wrong.status = model::ack_status_word(context.req.harts, 0);
    wrong.injected = true;
    emit(peer, wrong);
    ++peer.bad_acks;
  }
  emit(peer, ack);
  ++peer.acks_sent;
  if (env.chance(cfg.doubled_rate)) {
    XcMessage copy = ack;
    copy.injected = true;
    emit(peer, copy, env.random(0, 60));
    ++peer.bad_acks;
  }
  if (env.chance(cfg.unmatched_rate)) {
    XcMessage stray = ack;
    stray.tracker = tracker ^ 1;
    stray.seq = static_cast<uint16_t>(ack.seq ^ 0x4000);
    stray.injected = true;
    emit(peer, stray, env.random(0, 60));
    ++peer.bad_acks;
  }
  context.busy = false;
}

void XcFabric::tick_peer(XcPeer& peer) {
  const uint64_t now = env.cycle();
  if (peer.hello_queued) {
    XcMessage hello;
    hello.type = kXcHello;
    hello.generation = peer.generation;
    emit(peer, hello);
    peer.hello_queued = false;
    peer.own_hello_pending = true;
    peer.generations_sent |= 1u << peer.generation;
    ++peer.hellos_sent;
  }

  for (int tracker = 0; tracker < kTrackers; ++tracker) {
    XcPeer::Context& context = peer.contexts[tracker];
    if (!context.busy || context.ack_at == 0 || context.ack_at > now) continue;
    if (context.suppressed) {
      context.busy = false;
      ++peer.acks_suppressed;
    } else {
      send_ack(peer, tracker);
    }
  }

  // HELLO_ACK once every context of the DUT is free, behind the ACKs sent before
  if (peer.answer_owed >= 0 && peer.busy_contexts() == 0) {
    XcMessage answer;
    answer.type = kXcHelloAck;
    answer.generation = peer.answer_owed;
    emit(peer, answer);
    peer.answered = peer.answer_owed;
    peer.answer_owed = -1;
  }

  // Own requests: copies after the DUT's HELLO in doorbell order, then new ones on free trackers
  if (!world || !peer.ready()) return;
  std::vector<int> copies;
  for (int index : peer.tracker_request) {
    if (index >= 0 && peer.requests[index].resend) copies.push_back(index);
  }
  std::sort(copies.begin(), copies.end());
  for (int index : copies) {
    peer.requests[index].resend = false;
    send_request(peer, peer.requests[index]);
  }
  for (int tracker = 0; tracker < kTrackers && !peer.waiting.empty(); ++tracker) {
    if (peer.tracker_request[tracker] >= 0) continue;
    const int index = peer.waiting.front();
    peer.waiting.pop_front();
    PeerRequest& request = peer.requests[index];
    request.tracker = tracker;
    request.seq = peer.next_seq;
    peer.next_seq = peer.next_seq == 0xFFFF ? 1 : static_cast<uint16_t>(peer.next_seq + 1);
    request.sent = now;
    peer.tracker_request[tracker] = index;
    send_request(peer, request);
  }
}

void XcFabric::send_request(XcPeer& peer, PeerRequest& request) {
  // The model forgets requests at the DUT's reset, so a copy sent after it is noted again
  if (request.model_id < 0) {
    model::SdRequest model_request;
    for (int hart = 0; hart < kClusterHarts; ++hart) {
      if (request.harts >> hart & 1) model::set_target(model_request.targets, kClusterHarts * cluster + hart);
    }
    model_request.actions = request.actions;
    request.model_id = world->model->note_remote_request(model_request);
  }
  ++request.copies;

  XcMessage message;
  message.type = kXcReq;
  message.tracker = request.tracker;
  message.seq = request.seq;
  message.origin = request.origin;
  message.harts = request.harts;
  message.actions = request.actions;
  emit(peer, message);
}

// =============================================================================
// Expected outcome of each remote cluster, when the completion is seen
// =============================================================================

void XcFabric::before_completion(Shootdown& shootdown) {
  const int index = static_cast<int>(&shootdown - world->shootdowns.data());
  const uint64_t limit = deadline(index);
  const uint64_t written = shootdown.status_aw_cycle;

  for (int remote = 0; remote < kClusters; ++remote) {
    if (remote == cluster) continue;
    const uint32_t harts = cluster_harts(shootdown.request.targets, remote);
    if (harts == 0) continue;

    const RemoteTrack* sent = track(index, remote);
    const uint64_t ack = sent && sent->ack_delivered && sent->ack_delivered <= written ? sent->ack_delivered : 0;
    model::RemoteOutcome outcome;
    outcome.outcomes = 0;
    if (ack) {
      outcome.outcomes = model::REMOTE_ACK;
      outcome.ack_status = sent->status;
    }
    if (!ack || ack + kRaceMargin >= limit) outcome.outcomes |= model::REMOTE_TIMEOUT;
    world->model->note_remote_outcome(shootdown.model_id, remote, outcome);

    // One outcome for every target of the cluster
    if (shootdown.status_bytes.size() < 32) continue;
    bool consistent = false;
    for (uint8_t choice : {model::REMOTE_ACK, model::REMOTE_TIMEOUT}) {
      if (!(outcome.outcomes & choice)) continue;
      bool all = true;
      for (int hart = 0; hart < kClusterHarts; ++hart) {
        if (!(harts >> hart & 1)) continue;
        const uint8_t seen = model::status_of(shootdown.status_bytes.data(), kClusterHarts * remote + hart);
        const uint8_t wanted =
            choice == model::REMOTE_ACK ? uint8_t(outcome.ack_status >> (2 * hart) & 3) : model::ST_TIMEOUT;
        all = all && seen == wanted;
      }
      consistent = consistent || all;
    }
    if (!consistent) {
      uint32_t seen = 0;
      for (int hart = 0; hart < kClusterHarts; ++hart) {
        seen |= uint32_t(model::status_of(shootdown.status_bytes.data(), kClusterHarts * remote + hart)) << (2 * hart);
      }
      env.fail(format("request %u: cluster %d statuses 0x%08x, expected outcome mask %u (1 ACK 0x%08x, "
                      "4 timed out)", unsigned(shootdown.seq), remote, seen, unsigned(outcome.outcomes),
                      outcome.ack_status));
    }
  }
}

// =============================================================================
// Test bench and scene
// =============================================================================

namespace {

constexpr uint64_t kSceneBase = 0x4000'0000;
constexpr uint64_t kOldBase   = 0x9000'0000;
constexpr uint64_t kNewBase   = 0xA000'0000;

}  // namespace

Bench make_bench(Env& env, const std::vector<std::pair<int, PeerConfig>>& peers) {
  XcFabric& fabric = XcFabric::create(env);
  for (const auto& entry : peers) fabric.configure(entry.first, entry.second);
  World& world = World::create(env);
  fabric.bind(world);
  fabric.wait_handshake();
  return Bench{fabric, world};
}

PeerConfig slow_peer(uint64_t low, uint64_t high) {
  PeerConfig cfg;
  cfg.kind = PeerKind::Slow;
  cfg.ack_delay_min = low;
  cfg.ack_delay_max = high;
  return cfg;
}

Scene::Scene(World& target, int count) : world(target) {
  space = world.builder.new_space(model::Mode::Sv39);
  for (int page = 0; page < count; ++page) {
    pages.push_back(kSceneBase + (uint64_t(page) << 12));
    world.builder.map(space, pages.back(), kOldBase + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = world.builder.satp(space, 1);
}

void Scene::warm(uint32_t harts) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    if (!(harts >> hart & 1)) continue;
    for (uint64_t page : pages) {
      XlateReq req;
      req.va = page + 0x80;
      req.access = kFetch;
      world.env.core(hart, kItlb).push(req);
      req.access = kLoad;
      world.env.core(hart, kDtlb).push(req);
    }
  }
  world.drain();
}

void Scene::remap(int page) {
  ++remaps;
  world.builder.map(space, pages[page], kNewBase + (uint64_t(remaps) << 16) + (uint64_t(page) << 12), 0,
                    model::PTE_LEAF_RWX);
  world.commit_tables();
}

// =============================================================================
// Requests and the error log of the link tests
// =============================================================================

std::vector<model::Action> actions_of(const Scene& scene, int first, int count) {
  std::vector<model::Action> actions;
  for (int action = 0; action < count; ++action) {
    actions.push_back(World::addr_action(scene.pages[(first + action) % scene.pages.size()], 1));
  }
  return actions;
}

std::vector<model::Action> long_probes(int count) {
  constexpr uint64_t kIdleRange = 0x6000'0000;
  std::vector<model::Action> actions;
  for (int action = 0; action < count; ++action) {
    actions.push_back(World::addr_action(kIdleRange + (uint64_t(action) << 20), 256));
  }
  return actions;
}

model::TargetMask remote_targets(const World& world, uint32_t local, int cluster, uint32_t harts) {
  model::TargetMask mask = world.own_targets(local);
  for (int hart = 0; hart < kClusterHarts; ++hart) {
    if (harts >> hart & 1) model::set_target(mask, kClusterHarts * cluster + hart);
  }
  return mask;
}

int ring_checked(World& world, int initiator, const model::TargetMask& targets,
                 const std::vector<model::Action>& actions) {
  const RingResult ring = world.ring(initiator, targets, actions);
  if (!ring.accepted) world.env.fail("doorbell refused");
  return ring.index;
}

std::vector<uint64_t> drain_log(World& world, bool allow_lost) {
  std::vector<uint64_t> entries;
  for (;;) {
    const ApbResult status = world.env.apb().read(kRegErrStatus);
    if (!allow_lost && (status.data >> 8 & 0xFF) != 0) {
      world.env.fail(format("error log lost entries: ERR_STATUS 0x%08x", status.data));
    }
    if ((status.data & 0x1F) == 0) break;
    const ApbResult low = world.env.apb().read(kRegErrLo);
    const ApbResult high = world.env.apb().read(kRegErrHi);
    entries.push_back(uint64_t(high.data) << 32 | low.data);
  }
  return entries;
}

int count_kind(const std::vector<uint64_t>& entries, int kind) {
  int count = 0;
  for (uint64_t entry : entries) count += int(entry >> 60) == kind;
  return count;
}

}  // namespace tb
