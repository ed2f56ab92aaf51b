// =============================================================================
// tb_xc.h : inter-cluster link and peer-cluster models
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "pt_model.h"
#include "tb_env.h"

namespace tb {

class World;
struct Shootdown;

constexpr int kClusters     = 8;
constexpr int kClusterHarts = 16;
constexpr int kLinkBuffer   = 4;
constexpr int kTrackers     = 2;

enum XcType : int { kXcReq = 1, kXcAck = 2, kXcHello = 3, kXcHelloAck = 4 };
enum XcVc : int { kVcReq = 0, kVcAck = 1 };

// =============================================================================
// Messages
// =============================================================================

struct XcMessage {
  int      type = 0;
  int      src = 0;
  int      dst = 0;
  int      tracker = 0;
  uint16_t seq = 0;
  int      origin = 0;
  uint32_t harts = 0;
  uint32_t status = 0;
  std::vector<model::Action> actions;

  uint64_t sent = 0;                 // head taken from the sender
  uint64_t ready = 0;                // first cycle the fabric may deliver it
  uint64_t delivered = 0;            // head taken by the receiver
  bool     injected = false;         // a fault of a faulty peer
  int      shootdown = -1;           // ACK of a peer: the DUT request it answers

  // Raw flits with their own marks and VC, for malformed messages
  bool     raw = false;
  int      raw_vc = 0;
  std::vector<uint64_t> raw_flits;
  std::vector<uint8_t>  raw_marks;   // bit 0 head, bit 1 tail

  // HELLO travels as one copy on each VC
  int      copy_vc = kVcReq;

  int vc() const {
    if (raw) return raw_vc;
    if (type == kXcHello) return copy_vc;
    return type == kXcReq ? kVcReq : kVcAck;
  }
  std::vector<uint64_t> flits() const;
  std::string describe() const;
};

// Head flit fields; false with a reason when a field is out of range
bool decode_head(uint64_t head, XcMessage& message, std::string& reason);

// =============================================================================
// Peer cluster
// =============================================================================

enum class PeerKind { Normal, Slow, Silent, Resetting, Faulty };

struct PeerConfig {
  PeerKind kind = PeerKind::Normal;
  uint32_t online = 0xFFFF;
  uint64_t ack_delay_min = 4;
  uint64_t ack_delay_max = 40;

  // Extra transit of the peer's HELLO and ACK messages, to let one overtake another
  uint64_t hello_latency = 0;
  uint64_t ack_latency = 0;

  // Faulty: chance per ACK of each fault
  double unmatched_rate = 0.0;       // an extra ACK on a tracker with no request
  double doubled_rate = 0.0;         // the ACK sent twice
  double wrong_seq_rate = 0.0;       // an ACK with a wrong sequence number first
};

// A request that the peer sends to the DUT's harts
struct PeerRequest {
  int      model_id = -1;
  int      tracker = -1;
  uint16_t seq = 0;
  int      origin = 0;
  uint32_t harts = 0;
  std::vector<model::Action> actions;
  uint64_t sent = 0;
  uint64_t acked = 0;
  uint32_t status = 0;
  bool     dropped = false;          // the peer reset before the ACK
  bool     resend = false;           // to be sent again after the DUT's HELLO
  int      copies = 0;               // times sent
};

class XcPeer {
 public:
  int cluster = 0;
  PeerConfig cfg;

  // Handshake
  int  dut_hellos = 0;               // HELLOs of the DUT since its last reset
  std::array<bool, 2> dut_hello_copies{};   // copies of the DUT's next HELLO, per VC
  bool dut_hello_answered = false;   // HELLO_ACK sent for the DUT's last HELLO
  bool own_hello_pending = false;    // own HELLO sent, HELLO_ACK not yet back
  int  hellos_unanswered = 0;
  bool hello_queued = false;

  // DUT requests held, one per tracker
  struct Context {
    bool     busy = false;
    XcMessage req;
    uint64_t ack_at = 0;
    int      shootdown = -1;
  };
  std::array<Context, kTrackers> contexts;

  // Own requests
  std::deque<int> waiting;                               // indices into requests
  std::array<int, kTrackers> tracker_request{{-1, -1}};
  std::vector<PeerRequest> requests;
  uint16_t next_seq = 1;

  // Statistics
  int reqs_taken = 0;
  int acks_sent = 0;
  int bad_acks = 0;                  // injected ACKs that the DUT must drop and log
  int resets = 0;
  int acks_ignored = 0;              // DUT ACKs before the own HELLO_ACK
  int copies_dropped = 0;            // a REQ sent again for the request its context holds
  int reqs_dropped = 0;              // a REQ onto a context taken after the own reset
  uint64_t reset_cycle = 0;

  int busy_contexts() const;
  int outstanding() const;           // own requests sent or waiting
  bool ready() const { return !own_hello_pending && !hello_queued; }
};

// =============================================================================
// Fabric: the DUT's link pair and up to seven peers behind it
// =============================================================================

class XcFabric {
 public:
  // Created before the world, so that the DUT's first HELLOs are seen
  static XcFabric& create(Env& env);
  explicit XcFabric(Env& env);
  void bind(World& world);

  Env& env;
  World* world = nullptr;
  int cluster = 0;

  // Link settings
  uint64_t credit_delay_min = 1;     // fabric returns a DUT transmit credit
  uint64_t credit_delay_max = 6;
  uint64_t latency_min = 2;          // transit of a message
  uint64_t latency_max = 10;
  double   rx_gap = 0.0;             // chance of an idle cycle toward the DUT
  std::array<uint64_t, 2> credit_hold_until{{0, 0}};   // no DUT transmit credit back before it
  bool     strict_contexts = false;  // a REQ onto a context in use fails even in the race of a reset

  // SD_TIMEOUT as written by the test, for the expected outcomes
  uint64_t timeout = 0x10000;
  void set_timeout(uint32_t cycles);

  XcPeer& peer(int index) { return peers_[index]; }
  void configure(int index, const PeerConfig& cfg);
  bool present(int index) const { return index != cluster; }

  // The peer drops its state and sends HELLO
  void reset_peer(int index);

  // A request from a peer to the DUT's harts; returns its index in the peer
  int issue(int index, uint32_t harts, const std::vector<model::Action>& actions, int origin = 0);

  // Flits sent as they are from a peer, behind its earlier messages of that VC
  void inject_raw(int index, int vc, const std::vector<uint64_t>& flits, const std::vector<uint8_t>& marks);

  // Both HELLOs answered with every peer that answers at all
  bool handshake_done() const;
  void wait_handshake(uint64_t limit = 3000);

  // Nothing in flight, every credit back and no peer request waiting
  bool quiet() const;
  void wait_quiet(uint64_t limit = 40000);

  // What the DUT sent to one peer for one of its requests
  struct RemoteTrack {
    uint64_t req_sent = 0;
    int      tracker = -1;
    uint64_t ack_delivered = 0;
    uint32_t status = 0;
  };
  const RemoteTrack* track(int shootdown, int index) const;

  // Statistics
  int max_per_destination = 0;       // DUT requests held by one peer at once
  uint64_t flit_gaps = 0;
  uint64_t last_message_cycles = 0;  // head to tail of the DUT's last message
  int resent_reqs = 0;               // REQs sent again after the destination's HELLO
  int reqs_across_reset = 0;         // REQs taken from the DUT before its reset, delivered after
  int bad_acks() const;
  uint64_t dut_acks = 0;
  uint64_t dut_reqs = 0;
  std::vector<std::pair<uint64_t, int>> hellos_to_dut;   // delivery cycle, source

 private:
  void sample();
  void drive();
  void reset_port();
  void after_release();

  void from_dut(XcMessage message);
  void deliver_to_peer(XcPeer& peer, XcMessage& message);
  void delivered_to_dut(XcMessage& message);
  void tick_peer(XcPeer& peer);
  void emit(XcPeer& peer, XcMessage message, uint64_t delay = 0);
  void send_ack(XcPeer& peer, int tracker);
  void send_request(XcPeer& peer, PeerRequest& request);
  void check_request(XcPeer& peer, const XcMessage& message, int& shootdown);
  void before_completion(Shootdown& shootdown);
  uint64_t latency();

  std::array<XcPeer, kClusters> peers_;

  // Transmit side of the DUT
  std::array<int, 2> tx_credits_{{kLinkBuffer, kLinkBuffer}};
  std::array<std::deque<uint64_t>, 2> credit_due_;
  std::array<std::deque<uint64_t>, 2> pulse_cycles_;
  struct Assembly {
    bool open = false;
    uint64_t first_cycle = 0;
    std::vector<uint64_t> flits;
  };
  std::array<Assembly, 2> assembly_;
  std::array<std::deque<XcMessage>, kClusters> toward_peer_;

  // Receive side of the DUT
  std::array<int, 2> rx_credits_{{kLinkBuffer, kLinkBuffer}};
  std::array<std::array<std::deque<XcMessage>, kClusters>, 2> toward_dut_;
  struct Current {
    bool active = false;
    XcMessage message;
    std::vector<uint64_t> flits;
    size_t next = 0;
  };
  std::array<Current, 2> current_;

  bool was_in_reset_ = true;
  uint64_t dut_reset_cycle_ = 0;     // REQs sent before it may still arrive
  bool powered_up_ = false;
  std::array<bool, kClusters> answer_delivered_{};
  std::array<int, kClusters> peer_hellos_{};
  std::array<std::array<bool, 2>, kClusters> hello_copies_{};   // a peer's HELLO copies at the DUT
  std::array<uint16_t, kClusters> last_req_seq_{};
  std::array<bool, kClusters> any_req_seq_{};
  std::map<std::pair<int, int>, RemoteTrack> tracks_;
};

}  // namespace tb
