// =============================================================================
// tb_env.h : top-level testbench environment
// =============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vpt_top.h"

#ifndef TB_NUM_HARTS
#define TB_NUM_HARTS 16
#endif

namespace tb {

constexpr int kNumHarts = TB_NUM_HARTS;
constexpr int kTagBits  = 3;
constexpr int kTags     = 1 << kTagBits;
constexpr int kPaBits   = 56;

// Cycles after rst_ni rises during which the block is still in reset
constexpr int kResetRelease = 2;

// =============================================================================
// Failure reporting
// =============================================================================

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

// =============================================================================
// Translation records
// =============================================================================

enum Access : int { kFetch = 0, kLoad = 1, kStore = 2 };
enum Port : int { kItlb = 0, kDtlb = 1 };

struct HartCsr {
  uint64_t satp  = 0;
  uint64_t vsatp = 0;
  uint64_t hgatp = 0;
  bool sum   = false;
  bool mxr   = false;
  bool vsum  = false;
  bool vmxr  = false;
  bool adue  = false;
  bool hadue = false;
};

struct XlateReq {
  uint64_t va     = 0;
  int      access = kLoad;
  bool     priv_u = false;
  bool     virt   = false;
  bool     hlvx   = false;
};

struct XlateRsp {
  bool     fault    = false;
  uint64_t pa       = 0;
  int      cause    = 0;
  uint64_t tval     = 0;
  uint64_t tval2    = 0;
  bool     implicit = false;
};

struct Accepted {
  int      hart  = 0;
  int      port  = kItlb;
  int      tag   = 0;
  uint64_t id    = 0;
  XlateReq req;
  HartCsr  csr;
  uint64_t accept_cycle = 0;
  uint64_t event_stamp = 0;
};

// Checks one response; returns an empty string when it is acceptable
using XlateCheck = std::function<std::string(const Accepted&, const XlateRsp&, uint64_t cycle)>;

class Env;

// Random request stream of one port; exhausted once it has returned false
struct RequestSource {
  std::function<bool(XlateReq&)> next;
  bool exhausted = false;

  RequestSource& operator=(std::function<bool(XlateReq&)> function) {
    next = std::move(function);
    exhausted = false;
    return *this;
  }
  RequestSource& operator=(std::nullptr_t) {
    next = nullptr;
    exhausted = false;
    return *this;
  }
  explicit operator bool() const { return static_cast<bool>(next); }
};

// =============================================================================
// Behavioral core: one translation port of one hart
// =============================================================================

class CorePort {
 public:
  int hart = 0;
  int port = kItlb;

  // Issue control
  RequestSource source;
  double rate = 1.0;
  int    max_inflight = kTags;

  // Statistics
  uint64_t accepted = 0;
  uint64_t answered = 0;
  uint64_t last_latency = 0;
  XlateRsp last_rsp;
  Accepted last_record;

  std::function<void(const Accepted&, const XlateRsp&, uint64_t)> on_response;

  int  inflight() const;
  uint64_t oldest_accept() const;
  bool idle() const {
    return inflight() == 0 && !presenting_ && queue_.empty() && (!source || source.exhausted);
  }
  void push(const XlateReq& req) { queue_.push_back(req); }
  void clear_queue() { queue_.clear(); }
  size_t queued() const { return queue_.size(); }
  void abandon();

  // Scheduling
  void sample(Env& env);
  void drive(Env& env);

 private:
  std::vector<XlateReq> queue_;
  bool     presenting_ = false;
  int      present_tag_ = 0;
  XlateReq present_;
  bool     busy_[kTags] = {};
  Accepted record_[kTags];
  bool     fire_ = false;
  bool     rsp_valid_ = false;
  int      rsp_tag_ = 0;
  XlateRsp rsp_;
  bool     was_ready_ = false;
};

// =============================================================================
// Environment
// =============================================================================

class AxiSub;
class ApbDriver;

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t watchdog = 80000;
  bool native = false;
  bool verbose = false;
  bool zero_init = false;
};

class Env {
 public:
  explicit Env(const Options& options);
  ~Env();

  Vpt_top& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }
  bool chance(double probability);
  uint64_t random(uint64_t lo, uint64_t hi);

  const Options options;
  uint64_t watchdog = 0;
  bool native() const { return native_; }
  void set_native(bool native) { native_ = native; }

  // Components
  AxiSub& axi() { return *axi_; }
  ApbDriver& apb() { return *apb_; }
  CorePort& core(int hart, int port) { return cores_[hart * 2 + port]; }
  HartCsr csr[kNumHarts];

  // Every response goes through this check
  XlateCheck check;

  // Order of an accepted request among the checker's events, kept in its record
  std::function<uint64_t()> event_stamp;
  uint64_t next_request_id = 1;

  // Clocking
  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void reset(int cycles = 8);
  void assert_reset(bool asserted);
  bool in_reset() const { return !rst_n_ || !cold_n_; }

  // The cold reset alone; the first release of assert_reset also ends the power-on cold reset
  void assert_cold_reset(bool asserted);
  void cold_reset(int cycles = 8);
  int reset_release_cycles() const { return release_count_; }

  // Hooks that run once per cycle after the clock edge
  std::vector<std::function<void()>> monitors;

  // Hooks that run once per cycle before the clock edge, with the inputs settled
  std::vector<std::function<void()>> samplers;

  // End of test: every accepted request answered, then these checks
  std::vector<std::function<void()>> final_checks;
  void finish();

  // Test state that must outlive the test body, such as the scoreboard
  std::shared_ptr<void> attachment;

  [[noreturn]] void fail(const std::string& reason);

  // Records a failure and lets the test go on, so that later checks still run
  void fail_later(const std::string& reason);
  const std::string& deferred_failure() const { return deferred_; }
  void note(const std::string& text);

  bool all_cores_idle() const;
  uint64_t total_answered() const;

 private:
  void drive_csr();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpt_top> dut_;
  std::unique_ptr<AxiSub> axi_;
  std::unique_ptr<ApbDriver> apb_;
  std::vector<CorePort> cores_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool native_ = false;
  std::string deferred_;
  bool rst_n_ = false;
  bool cold_n_ = false;
  int release_count_ = kResetRelease;
};

}  // namespace tb
