// =============================================================================
// tb_axi.h : AXI5 subordinate over the sparse memory
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "sparse_mem.h"
#include "tb_env.h"

namespace tb {

constexpr int kAtomicCompare = 0x31;
constexpr int kRespOkay   = 0;
constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;

struct AxiConfig {
  int latency_min = 40;
  int latency_max = 40;
  double ar_ready = 1.0;
  double aw_ready = 1.0;
  double w_ready  = 1.0;
  double r_gap    = 0.0;
  double b_gap    = 0.0;
  bool interleave = false;

  // Cycles from the last write beat to its B response, the read latency when negative
  int b_latency = -1;
};

// Error ranges live in the memory; these pick DECERR over SLVERR
struct DecodeErrorRange {
  uint64_t lo = 0;
  uint64_t hi = 0;
};

struct SlowRange {
  uint64_t lo = 0;
  uint64_t hi = 0;
  int latency = 0;
};

// One finished write burst or atomic, as applied to memory
struct WriteEvent {
  int      id = 0;
  uint64_t addr = 0;
  int      beats = 0;
  int      atop = 0;
  uint64_t aw_cycle = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t apply_cycle = 0;
  int      resp = kRespOkay;
  std::vector<uint8_t> data;
  std::vector<uint8_t> strobe;
};

struct ReadEvent {
  int      id = 0;
  uint64_t addr = 0;
  int      beats = 0;
  uint64_t ar_cycle = 0;
  uint64_t last_beat_cycle = 0;
  int      resp = kRespOkay;
};

class AxiSub {
 public:
  explicit AxiSub(Env& env) : env_(env) {}

  AxiConfig cfg;
  model::SparseMem* memory = nullptr;
  std::vector<DecodeErrorRange> decode_errors;
  std::vector<SlowRange> slow;

  // Read data is taken from memory when the address is accepted, else when the beat leaves
  bool capture_at_issue = false;

  // Observers
  std::function<void(const ReadEvent&)> on_read_issue;
  std::function<void(const ReadEvent&)> on_read_done;
  std::function<void(const WriteEvent&)> on_write;
  std::function<void(int id, int resp, uint64_t cycle)> on_bresp;

  // Statistics
  int  max_reads_outstanding = 0;
  int  max_walker_reads = 0;
  int  max_sd_writes = 0;
  uint64_t reads_total = 0;
  uint64_t atomics_total = 0;
  uint64_t atomics_failed = 0;

  void flush();

  void sample();
  void drive();

 private:
  struct Read {
    int      id = 0;
    uint64_t addr = 0;
    int      beats = 0;
    int      size = 0;
    int      sent = 0;
    uint64_t due = 0;
    uint64_t ar_cycle = 0;
    int      resp = kRespOkay;
    bool     atomic = false;
    uint64_t atomic_old = 0;
    uint64_t compare = 0;
    uint64_t swap = 0;
    std::vector<uint64_t> captured;
    uint64_t seq = 0;
  };

  struct Write {
    int      id = 0;
    uint64_t addr = 0;
    int      beats = 0;
    int      size = 0;
    int      atop = 0;
    int      got = 0;
    uint64_t aw_cycle = 0;
    std::vector<uint8_t> data;
    std::vector<uint8_t> strobe;
  };

  struct Bresp {
    int      id = 0;
    int      resp = kRespOkay;
    uint64_t due = 0;
    uint64_t seq = 0;
  };

  int  latency_for(uint64_t addr);
  int  error_for(uint64_t addr, size_t count, bool write) const;
  void finish_write(Write& write);
  void complete_atomic(Read& read);
  void check_stable();

  Env& env_;
  std::vector<Read> reads_;
  std::deque<Write> writes_;
  std::deque<std::pair<std::vector<uint8_t>, std::vector<uint8_t>>> wbeats_;
  std::vector<bool> wlast_;
  std::vector<Bresp> bresps_;
  uint64_t seq_ = 0;

  // Subordinate outputs
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool r_valid_ = false;
  int  r_index_ = -1;
  bool b_valid_ = false;
  int  b_index_ = -1;

  // Sampled handshakes
  bool ar_fire_ = false;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool r_fire_ = false;
  bool b_fire_ = false;

  // Manager stability checks
  struct Held {
    bool valid = false;
    uint64_t addr = 0;
    int id = 0;
    int len = 0;
  };
  Held ar_held_;
  Held aw_held_;
  int  open_bursts_ = 0;
};

}  // namespace tb
