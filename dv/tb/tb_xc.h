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
constexpr int kGenerations  = 16;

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
  int      generation = 0;
  std::vector<model::Action> actions;

  uint64_t sent = 0;                 // head taken from the sender
  uint64_t ready = 0;                // first cycle the fabric may deliver it
  uint64_t delivered = 0;            // head taken by the receiver
  bool     injected = false;         // a fault of a faulty peer
  int      shootdown = -1;           // REQ of the DUT, or a peer's ACK of one: the DUT request
  uint64_t serial = 0;               // DUT messages, in the order of their heads
  bool     complete = true;          // DUT message whose tail has been sent

  // Raw flits with their own marks and VC, for malformed messages
  bool     raw = false;
  int      raw_vc = 0;
  std::vector<uint64_t> raw_flits;
  std::vector<uint8_t>  raw_marks;   // bit 0 head, bit 1 tail

  int vc() const {
    if (raw) return raw_vc;
    return type == kXcReq || type == kXcHello ? kVcReq : kVcAck;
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

  // Extra transit of the peer's messages, to let one overtake another or arrive late
  uint64_t hello_latency = 0;
  uint64_t ack_latency = 0;
  uint64_t hello_ack_latency = 0;
  uint64_t req_latency = 0;

  // Chance that a DUT context is not yet dispatched when the DUT's HELLO is handled
  double undispatched = 0.5;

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
  int      life = 0;                 // the peer's resets before it was issued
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

  // Own handshake
  int  generation = 0;
  bool own_hello_pending = false;    // own HELLO sent, HELLO_ACK of the generation not yet back
  bool hello_queued = false;
  uint32_t generations_sent = 0;     // bit per generation of an own HELLO
  int  hellos_sent = 0;
  int  stale_answers = 0;            // HELLO_ACKs of another generation, ignored

  // The DUT's handshake
  int  dut_hellos = 0;               // HELLOs of the DUT since its last reset
  std::vector<uint64_t> dut_hello_cycles;   // when the DUT sent each of them
  int  answer_owed = -1;             // generation of the HELLO_ACK to send, -1 none
  int  answered = -1;                // generation of the last HELLO_ACK sent

  // DUT requests held, one per tracker
  struct Context {
    bool     busy = false;
    bool     suppressed = false;     // finishing after the DUT's HELLO, no ACK
    XcMessage req;
    uint64_t ack_at = 0;
    int      shootdown = -1;
  };
  std::array<Context, kTrackers> contexts;

  // REQ intake, held by a REQ whose context is in use
  bool     blocked = false;
  uint64_t blocked_serial = 0;
  int      absorbed = 0;             // flits taken into the receive buffer behind the held REQ

  // ACKs of REQs injected by the test, as tracker and sequence number
  std::vector<std::pair<int, uint16_t>> extra_acks;

  // Own requests
  std::deque<int> waiting;                               // indices into requests
  std::array<int, kTrackers> tracker_request{{-1, -1}};
  std::vector<PeerRequest> requests;
  uint16_t next_seq = 1;

  // Statistics
  int reqs_taken = 0;
  int reqs_waited = 0;               // REQs that waited for a context in use
  int reqs_applied_twice = 0;        // a copy of a REQ applied again
  int acks_sent = 0;
  int acks_suppressed = 0;
  int bad_acks = 0;                  // injected ACKs that the DUT must drop and log
  int resets = 0;
  int acks_ignored = 0;              // DUT ACKs before the own HELLO_ACK, or of a copy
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
  double   ack_first = 0.5;          // chance that an ACK flit goes first toward the DUT
  std::array<uint64_t, 2> credit_hold_until{{0, 0}};   // no DUT transmit credit back before it
  std::array<uint64_t, 2> rx_hold_until{{0, 0}};       // no flit toward the DUT on the VC before it

  // SD_TIMEOUT as written by the test, for the expected outcomes
  uint64_t timeout = 0x10000;
  void set_timeout(uint32_t cycles);

  XcPeer& peer(int index) { return peers_[index]; }
  void configure(int index, const PeerConfig& cfg);
  bool present(int index) const { return index != cluster; }

  // The peer drops its state, steps its generation and sends HELLO
  void reset_peer(int index);

  // A request from a peer to the DUT's harts; returns its index in the peer
  int issue(int index, uint32_t harts, const std::vector<model::Action>& actions, int origin = 0);

  // Flits sent as they are from a peer, behind its earlier messages of that VC
  void inject_raw(int index, int vc, const std::vector<uint64_t>& flits, const std::vector<uint8_t>& marks);

  // Every HELLO answered with every peer that answers at all
  bool handshake_done() const;
  void wait_handshake(uint64_t limit = 3000);

  // Nothing in flight, every credit back and no peer request waiting
  bool quiet() const;
  void wait_quiet(uint64_t limit = 40000);

  // The DUT's link generation as the specification steps it
  int dut_generation() const { return dut_generation_; }
  bool answer_taken(int index) const { return answer_taken_[index]; }
  uint64_t answer_taken_cycle(int index) const { return answer_cycle_[index]; }

  // The DUT's transmitter inside a message of the VC, and its credits in hand
  bool dut_inside(int vc) const { return assembly_[vc].open; }
  int dut_credits(int vc) const { return tx_credits_[vc]; }

  // What the DUT sent to one peer for one of its requests
  struct RemoteTrack {
    uint64_t req_sent = 0;
    int      sends = 0;
    int      tracker = -1;
    uint64_t ack_seen = 0;           // first ACK of the peer for it at the DUT, taken or not
    uint64_t ack_delivered = 0;      // first ACK the DUT may take for it
    uint32_t status = 0;
    uint64_t applied = 0;            // the peer last took it
  };
  const RemoteTrack* track(int shootdown, int index) const;

  // ACKs that the DUT must drop and log since its last reset, and those in a race with a timeout
  int late_acks = 0;
  int late_acks_unsure = 0;

  // Statistics
  int max_per_destination = 0;       // DUT requests held by one peer at once
  uint64_t flit_gaps = 0;
  uint64_t last_message_cycles = 0;  // head to tail of the DUT's last message
  int resent_reqs = 0;               // REQs sent again after the destination's HELLO
  int reqs_across_reset = 0;         // REQs taken from the DUT before its reset, delivered after
  int acks_inside_reqs = 0;          // ACK flits sent by the DUT between the flits of its REQ
  int acks_into_reqs = 0;
  int stale_answers_to_dut = 0;      // HELLO_ACKs of another generation than the DUT's            // ACK flits toward the DUT between the flits of a REQ
  int bad_acks() const;
  uint64_t dut_acks = 0;
  uint64_t dut_reqs = 0;
  uint64_t dut_reset_cycle = 0;

  struct HelloSeen {
    uint64_t cycle = 0;
    int      src = 0;
    int      generation = 0;
  };
  std::vector<HelloSeen> hellos_to_dut;
  int hellos_to_dut_from(int index, uint64_t since) const;

 private:
  struct CreditDue {
    uint64_t due = 0;
    int      dst = 0;
    uint64_t serial = 0;
  };

  void sample();
  void drive();
  void reset_port();
  void after_release();
  void chip_reset();

  void dut_flit(int vc, uint64_t flit, bool head, bool tail);
  void from_dut(XcMessage& message);
  bool credit_free(int vc);
  void peer_intake(XcPeer& peer);
  void deliver_to_peer(XcPeer& peer, XcMessage& message);
  void handle_dut_hello(XcPeer& peer, const XcMessage& message);
  void take_dut_req(XcPeer& peer, XcMessage& message);
  void delivered_to_dut(XcMessage& message);
  void tick_peer(XcPeer& peer);
  void emit(XcPeer& peer, XcMessage message, uint64_t delay = 0);
  void send_ack(XcPeer& peer, int tracker);
  void send_request(XcPeer& peer, PeerRequest& request);
  void check_request(XcPeer& peer, const XcMessage& message, int& shootdown);
  void before_completion(Shootdown& shootdown);
  uint64_t deadline(int shootdown) const;
  uint64_t latency();

  std::array<XcPeer, kClusters> peers_;

  // Transmit side of the DUT
  std::array<int, 2> tx_credits_{{kLinkBuffer, kLinkBuffer}};
  std::array<std::deque<CreditDue>, 2> credit_due_;
  std::array<std::deque<uint64_t>, 2> pulse_cycles_;
  struct Assembly {
    bool open = false;
    uint64_t first_cycle = 0;
    uint64_t serial = 0;
    int dst = 0;
    std::vector<uint64_t> flits;
  };
  std::array<Assembly, 2> assembly_;
  uint64_t next_serial_ = 1;
  std::array<std::array<std::deque<XcMessage>, kClusters>, 2> toward_peer_;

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

  // Resets and the DUT's handshake
  bool was_in_reset_ = true;
  bool cold_ = true;
  int  dut_generation_ = 0;
  std::array<bool, kClusters> answer_taken_{};       // HELLO_ACK of the DUT's generation taken
  std::array<uint64_t, kClusters> answer_cycle_{};
  std::array<int, kClusters> hellos_before_answer_{};
  std::array<uint16_t, kClusters> last_req_seq_{};
  std::array<bool, kClusters> any_req_seq_{};
  std::map<std::pair<int, int>, RemoteTrack> tracks_;
  std::map<int, uint64_t> deadlines_;
};

// =============================================================================
// Test bench: the fabric and the world, and a page set shared by every hart
// =============================================================================

struct Bench {
  XcFabric& fabric;
  World& world;
};

// Peers are configured before the reset, so that the first HELLO exchange
// uses their settings and a silent peer never answers it.
Bench make_bench(Env& env, const std::vector<std::pair<int, PeerConfig>>& peers);

PeerConfig slow_peer(uint64_t low, uint64_t high);

// One Sv39 space of 4 KiB pages under ASID 1, on every hart
struct Scene {
  World& world;
  int space = -1;
  std::vector<uint64_t> pages;
  int remaps = 0;

  Scene(World& target, int count);

  // Every page fetched and loaded once by each hart of the mask
  void warm(uint32_t harts);

  // The page moved to a new frame and the tables committed
  void remap(int page);
};

// =============================================================================
// Requests and the error log of the link tests
// =============================================================================

// One ADDR action of one page each, from page first of the scene on
std::vector<model::Action> actions_of(const Scene& scene, int first, int count);

// Actions of 256 pages each in a range that no page of a scene uses, which
// keep an agent probing for about 256 cycles apiece
std::vector<model::Action> long_probes(int count);

// The local harts of the mask and the harts of one other cluster
model::TargetMask remote_targets(const World& world, uint32_t local, int cluster, uint32_t harts);

// A doorbell that must be accepted, and its request's index
int ring_checked(World& world, int initiator, const model::TargetMask& targets,
                 const std::vector<model::Action>& actions);

// Every entry of the error log, failing on a lost one unless allowed
std::vector<uint64_t> drain_log(World& world, bool allow_lost = false);

int count_kind(const std::vector<uint64_t>& entries, int kind);

}  // namespace tb
