// =============================================================================
// tb_world.h : memory, model, scoreboard and shootdown checker
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "pt_builder.h"
#include "pt_model.h"
#include "pt_shadow.h"
#include "sparse_mem.h"
#include "tb_apb.h"
#include "tb_axi.h"
#include "tb_env.h"

namespace tb {

// =============================================================================
// Register map
// =============================================================================

constexpr uint32_t kRegId          = 0x000;
constexpr uint32_t kRegBuild       = 0x004;
constexpr uint32_t kRegOnline      = 0x008;
constexpr uint32_t kRegSdTimeout   = 0x00C;
constexpr uint32_t kRegErrStatus   = 0x010;
constexpr uint32_t kRegErrLo       = 0x014;
constexpr uint32_t kRegErrHi       = 0x018;
constexpr uint32_t kRegErrClear    = 0x01C;
constexpr uint32_t kRegPartCtrl    = 0x040;
constexpr uint32_t kRegCntCtrl     = 0x180;
constexpr uint32_t kRegCmdPage     = 0x1000;
constexpr uint32_t kCmdPageStride  = 64;

constexpr uint32_t kCmdPayloadLo   = 0x00;
constexpr uint32_t kCmdPayloadHi   = 0x04;
constexpr uint32_t kCmdTarget0     = 0x08;
constexpr uint32_t kCmdDoorbell    = 0x18;
constexpr uint32_t kCmdStatus      = 0x1C;
constexpr uint32_t kCmdWerr        = 0x20;

constexpr uint32_t kIdValue        = 0x50544C42;

// BUILD[31:24], major and minor version
constexpr uint32_t kBuildRelease   = 0x11;
constexpr uint32_t kBuildSv57      = 1u << 1;
constexpr uint32_t kBuildSv57x4    = 1u << 2;

// Memory layout used by the tests
constexpr uint64_t kTablePool      = 0x8000'0000;
constexpr uint64_t kTablePoolSize  = 0x1000'0000;
constexpr uint64_t kPayloadArea    = 0x7000'0000;

inline uint32_t cmd_reg(int hart, uint32_t offset) { return kRegCmdPage + kCmdPageStride * hart + offset; }

// The block sees a change of a hart's context inputs at most this many cycles
// after it is driven
constexpr int kContextDelay = 3;

// Event counters
constexpr int      kCounters       = 8;
constexpr int      kCounterLatency = 11;
constexpr uint32_t kCntSumCluster  = 1u << 12;
constexpr uint32_t kCntFreeze      = 1u << 0;
constexpr uint32_t kCntClear       = 1u << 1;

enum Event : uint32_t {
  kEvItlbLookup  = 1,
  kEvItlbMiss    = 2,
  kEvDtlbLookup  = 3,
  kEvDtlbMiss    = 4,
  kEvL2Lookup    = 5,
  kEvL2Miss      = 6,
  kEvMergedMiss  = 7,
  kEvWalk        = 8,
  kEvWalkCycles  = 9,
  kEvWalkRestart = 10,
  kEvStaleFill   = 11,
  kEvSdRequest   = 12,
  kEvSdAction    = 13,
  kEvHoldCycles  = 14,
  kEvPurged      = 15,
  kEvOverpurged  = 16,
  kEvArrayError  = 17,
  kEvSdTimeout   = 18,
  kEvAckDropped  = 19,
  kEvCycles      = 20,
  kEvWalkStale   = 21
};

inline uint32_t cnt_sel_reg(int counter) { return 0x100 + 16 * counter; }
inline uint32_t cnt_lo_reg(int counter) { return 0x104 + 16 * counter; }
inline uint32_t cnt_hi_reg(int counter) { return 0x108 + 16 * counter; }
inline uint32_t cnt_select(uint32_t event, int hart, bool cluster = false) {
  return event | uint32_t(hart & 0xF) << 8 | (cluster ? kCntSumCluster : 0);
}

// =============================================================================
// Shootdown request as tracked by the checker
// =============================================================================

struct Shootdown {
  int      model_id = -1;
  int      initiator = 0;
  uint64_t base = 0;
  uint16_t seq = 0;
  model::SdRequest request;
  uint64_t doorbell_cycle = 0;
  uint64_t last_payload_beat = 0;
  bool     payload_read = false;
  bool     status_written = false;
  uint64_t status_aw_cycle = 0;
  bool     completed = false;
  uint64_t completion_aw_cycle = 0;
  uint64_t completion_cycle = 0;
  int      status_resp = 0;
  int      completion_resp = 0;
  bool     freed = false;
  bool     abandoned = false;
  std::vector<uint8_t> status_bytes;
};

struct RingResult {
  bool     accepted = false;
  int      index = -1;
  uint32_t status = 0;
};

// =============================================================================
// World
// =============================================================================

class World {
 public:
  // Resets the block, reads the build and attaches memory and scoreboard. The
  // environment owns the world, so its checks run after the test body too.
  static World& create(Env& env, int reset_cycles = 8);
  explicit World(Env& env, int reset_cycles = 8);

  Env& env;
  model::SparseMem mem;
  model::PtBuilder builder;
  std::unique_ptr<model::PtModel> model;
  model::Build build = model::Build::Hyp;
  uint32_t online_mask = 0;
  unsigned cluster = 0;

  // Target mask of the own cluster's harts, at the cluster's place in the mask
  model::TargetMask own_targets(uint32_t harts) const;

  // Translation checks. Beside its own context, an answer takes as live every
  // context that the hart's inputs held from kContextDelay cycles before its
  // request was accepted to the cycle before the answer, and that a request of
  // the hart was accepted with before the answer. An entry of another context
  // under the same tag written before that is a reuse, which the model is told
  // of.
  bool check_responses = true;
  uint64_t responses_checked = 0;
  std::string check(const Accepted& record, const XlateRsp& rsp, uint64_t cycle);

  // Blocking single translation
  XlateRsp translate(int hart, int port, const XlateReq& req, uint64_t* latency = nullptr,
                     uint64_t limit = 20000);
  void drain(uint64_t limit = 40000);

  // Software page table change: tells the model
  void commit_tables();

  // Shootdowns
  std::vector<Shootdown> shootdowns;
  uint64_t next_payload = kPayloadArea;
  uint64_t alloc_payload();
  RingResult ring(int initiator, const model::TargetMask& targets, const std::vector<model::Action>& actions,
                  uint64_t base = 0, bool payload_error = false);

  // Doorbell alone, for a command page that already holds base and targets
  RingResult ring_bell(int initiator, const model::TargetMask& targets, const std::vector<model::Action>& actions,
                       uint64_t base);
  void wait_complete(int index, uint64_t limit = 50000);

  // Runs when a completion record is seen, before the model checks it
  std::function<void(Shootdown&)> before_completion;

  void wait_all_complete(uint64_t limit = 40000);
  int outstanding_shootdowns() const;

  static model::TargetMask local_targets(uint32_t harts);
  static model::Action addr_action(uint64_t va, unsigned pages, bool use_asid = false, uint16_t asid = 0);
  static model::Action asid_action(uint16_t asid, bool scope_vs = false, uint16_t vmid = 0);

  // Reset of the block: requests in flight are abandoned and the model starts again
  void note_reset();

  // Registers
  void set_online(uint32_t mask);
  uint32_t all_harts_mask() const { return kNumHarts >= 32 ? ~0u : ((1u << kNumHarts) - 1); }
  void select_counter(int counter, uint32_t select);
  uint64_t read_counter(int counter);

  // Purge counts: the shadow follows the TLB contents from the answers, and
  // after each completion the cluster's PURGED and OVERPURGED counters must
  // equal its counts. Only for tests whose TLB contents the answers decide.
  std::unique_ptr<model::TlbShadow> shadow;
  model::PurgeCount purges_expected;
  int purge_checks = 0;
  void track_purges();
  void check_purge_counts();

  // Model helpers
  static model::XlateReq to_model(const XlateReq& req, int tag);

  // A request that two quiesce windows of its hart have sent back must be
  // answered within this many cycles of the second. No check while unset.
  std::function<uint64_t()> sendback_bound;

 private:
  // Cover points of the test plan, and the send-backs of each port's oldest request
  struct Plan;
  std::shared_ptr<Plan> plan_;
  void plan_sample();
  void plan_request_flit(uint64_t flit, bool head, bool tail);
  void plan_doorbell(int index);
  void plan_completion(int index, const std::vector<uint8_t>& record);

  RingResult ring_page(int initiator, const model::TargetMask& targets, const std::vector<model::Action>& actions,
                       uint64_t base, bool payload_error, bool write_page);
  void on_write(const WriteEvent& event);
  void apply_to_shadow(const Shootdown& shootdown);
  void on_read_done(const ReadEvent& event);

  // Context inputs of each hart: every change, oldest first, back to
  // kContextDelay cycles before the oldest request in flight, and the
  // distinct contexts that its requests were accepted with since reset
  struct HeldContext {
    uint64_t cycle = 0;
    HartCsr  csr;
  };
  struct HartContexts {
    std::deque<HeldContext> held;
    std::vector<HartCsr>    sampled;
    uint64_t                accepted = 0;
  };
  std::shared_ptr<std::vector<HartContexts>> contexts_;
  std::vector<HartCsr> live_between(int hart, bool virt, uint64_t first, uint64_t last) const;

  // Harts set online again that have not accepted a request since, with their counts at that write
  uint32_t returning_ = 0;
  uint64_t accepted_at_return_[kNumHarts] = {};
  uint64_t accepted_by(int hart) const;

  // Shootdown index of each write on ID 8 awaiting its response, -1 for a status vector
  std::deque<int> sd_writes_;
};

}  // namespace tb
