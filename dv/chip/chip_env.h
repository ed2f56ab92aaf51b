// =============================================================================
// chip_env.h : eight-cluster clocking, reset and link fabric
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_chip.h"
#include "tb_env.h"

namespace chip {

constexpr int kClusters = 8;
constexpr int kVcs = 2;
constexpr int kLinkCredits = 4;

enum Vc : int { kVcReq = 0, kVcAck = 1 };
enum MessageType : int { kMsgReq = 1, kMsgAck = 2, kMsgHello = 3, kMsgHelloAck = 4 };

class ChipEnv;

// =============================================================================
// Link fabric
// =============================================================================

struct Flit {
  uint64_t data = 0;
  int      vc = 0;
  bool     head = false;
  bool     tail = false;
  int      source = 0;
  int      dest = 0;
  int      type = 0;
  uint64_t ready = 0;
  uint64_t message = 0;         // message number, from 1
  uint64_t epoch = 0;           // source reset count when the flit was taken
  uint64_t dest_epoch = 0;      // dest reset count when the head was taken
  bool     cut = false;         // last flit taken of a message cut by a source reset
};

// One whole message as delivered or dropped, for the tests
struct Message {
  uint64_t id = 0;
  int      type = 0;
  int      source = 0;
  int      dest = 0;
  int      vc = 0;
  uint64_t head_cycle = 0;      // head flit taken from the source
  uint64_t cycle = 0;           // tail delivered or dropped
  bool     delivered = false;
  std::vector<uint64_t> flits;
};

struct FabricConfig {
  int drain_min = 1;            // ingress buffer to the fabric core
  int drain_max = 6;
  int transit_min = 2;          // fabric core to the receive link
  int transit_max = 12;
  double deliver_rate = 0.8;    // chance that a receive link carries a ready flit
};

class Fabric {
 public:
  explicit Fabric(ChipEnv& env);

  FabricConfig cfg;

  // Receive side of a cluster held: nothing is delivered to it
  std::array<bool, kClusters> hold{};

  // Transmit side held: the cluster's ingress buffers do not drain
  std::array<bool, kClusters> hold_tx{};

  // Held pairs: bit d of hold_pair[s] keeps messages from s to d in the fabric
  std::array<uint32_t, kClusters> hold_pair{};

  // Observers; sent holds the head of every message taken from a cluster
  std::vector<Message> sent;
  std::vector<Message> delivered;
  std::vector<Message> dropped;
  std::function<void(const Message&)> on_deliver;
  uint64_t flits_taken = 0;
  uint64_t flits_delivered = 0;

  // Every flit taken has been delivered or dropped
  bool idle() const;

  // Every receive buffer of a live, unheld cluster has returned its credits
  bool credits_home() const;

  // Flits waiting and credits left, for failure messages
  std::string describe() const;

  // A message made up by a test, delivered to dest on vc like any other. Its
  // flits travel in a queue of their own, so no real message is split.
  void inject(int dest, int vc, const std::vector<Flit>& flits);

  void sample();
  void drive();
  void cluster_reset(int cluster);

  // Link generation of the cluster's current life: 1 after the cold reset,
  // one more after each cluster reset, modulo 16
  int generation(int cluster) const;

 private:
  struct Open {
    bool     active = false;
    int      dest = 0;
    int      expected = 0;      // flits of the message, 0 while unknown
    int      count = 0;
    int      type = 0;
    uint64_t id = 0;
    uint64_t dest_epoch = 0;
  };

  int  live_credits(int cluster) const;
  bool link_up(int cluster) const;
  void take(int source, const Flit& flit);
  void move(int source, int vc);
  void deliver(int dest, int source, int vc);
  void drop(const Flit& flit);
  bool doomed(const Flit& flit);
  void check_head(int source, const Flit& flit, Open& open);

  ChipEnv& env_;

  // Credits the fabric has left toward each receiver, and that each
  // transmitter holds as the fabric counts them
  std::array<std::array<int, kVcs>, kClusters> rx_credits_{};
  std::array<std::array<int, kVcs>, kClusters> tx_credits_{};
  std::array<uint64_t, kClusters> epoch_{};

  // Generations of the HELLOs each cluster has received from each other one in its life
  std::array<std::array<uint32_t, kClusters>, kClusters> hello_seen_{};

  // Ingress buffer per source and VC, then one queue per source, dest and VC
  std::array<std::array<std::deque<Flit>, kVcs>, kClusters> ingress_;
  std::array<std::array<std::array<std::deque<Flit>, kVcs>, kClusters>, kClusters> queue_;

  // Message being taken from each source, and being delivered to each dest
  std::array<std::array<Open, kVcs>, kClusters> tx_open_{};
  std::array<std::array<int, kVcs>, kClusters> rx_owner_{};
  std::array<std::array<Message, kVcs>, kClusters> rx_message_{};

  // Once one flit of a message is dropped, the rest of it is dropped too
  std::set<uint64_t> dropped_ids_;
  uint64_t next_message_ = 1;

  // Next cycle's link inputs
  std::array<bool, kClusters> rx_valid_{};
  std::array<Flit, kClusters> rx_flit_{};
  std::array<int, kClusters> tx_credit_{};
};

// =============================================================================
// Environment
// =============================================================================

struct ChipOptions {
  std::string test;
  uint64_t seed = 1;
  uint64_t watchdog = 200000;
  bool verbose = false;
  bool zero_init = false;
};

class ChipEnv {
 public:
  explicit ChipEnv(const ChipOptions& options);
  ~ChipEnv();

  const ChipOptions options;

  Vtb_chip& top() { return *top_; }
  tb::Env& cluster(int index) { return *clusters_[index]; }
  Fabric& fabric() { return *fabric_; }
  uint64_t cycle() const { return cycle_; }
  bool chance(double probability);
  uint64_t random(uint64_t lo, uint64_t hi);

  // Clocking
  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void reset_all(int cycles = 8);

  // One cluster: reset asserted now, released after cycles (0 holds it
  // until release_cluster)
  void reset_cluster(int cluster, int cycles);
  void release_cluster(int cluster) { release_at_[cluster] = 1; }
  bool in_reset(int cluster) { return cluster_ref(cluster).in_reset(); }

  // Out of reset and past its release cycles
  bool live(int cluster) { return !in_reset(cluster) && cluster_ref(cluster).reset_release_cycles() == 0; }
  uint64_t reset_count(int cluster) const { return reset_count_[cluster]; }
  uint64_t reset_cycle(int cluster) const { return reset_cycle_[cluster]; }

  std::vector<std::function<void()>> monitors;
  std::vector<std::function<void(int cluster)>> on_reset;

  [[noreturn]] void fail(const std::string& reason);
  void fail_later(const std::string& reason);
  std::string failure() const;
  void note(const std::string& text);

  // Every accepted request of every cluster answered, then these checks
  std::vector<std::function<void()>> final_checks;
  void finish();

  // Test state that must outlive the test body, such as the world
  std::shared_ptr<void> attachment;

 private:
  tb::Env& cluster_ref(int index) const { return *clusters_[index]; }
  void copy_inputs(int cluster);
  void copy_outputs(int cluster);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_chip> top_;
  std::vector<std::unique_ptr<tb::Env>> clusters_;
  std::unique_ptr<Fabric> fabric_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  std::string deferred_;
  std::array<int, kClusters> release_at_{};
  std::array<uint64_t, kClusters> reset_count_{};
  std::array<uint64_t, kClusters> reset_cycle_{};
};

}  // namespace chip
