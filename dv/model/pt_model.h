// =============================================================================
// pt_model.h : transaction-level model of translation and shootdown
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "pt_builder.h"
#include "sparse_mem.h"

namespace model {

// =============================================================================
// Translation types
// =============================================================================

enum class Build : uint8_t { Hyp, Native };

// Same encoding as the access type of the design
enum class Access : uint8_t { Fetch = 0, Load = 1, Store = 2 };

constexpr uint8_t EXC_INST_ACCESS  = 1;
constexpr uint8_t EXC_LOAD_ACCESS  = 5;
constexpr uint8_t EXC_STORE_ACCESS = 7;
constexpr uint8_t EXC_INST_PAGE    = 12;
constexpr uint8_t EXC_LOAD_PAGE    = 13;
constexpr uint8_t EXC_STORE_PAGE   = 15;
constexpr uint8_t EXC_INST_GUEST   = 20;
constexpr uint8_t EXC_LOAD_GUEST   = 21;
constexpr uint8_t EXC_STORE_GUEST  = 23;

// Context inputs of one hart, sampled when a request is accepted
struct HartCtx {
  uint64_t satp = 0;
  uint64_t vsatp = 0;
  uint64_t hgatp = 0;
  bool     sum = false;
  bool     mxr = false;
  bool     vsum = false;
  bool     vmxr = false;
  bool     adue = false;
  bool     hadue = false;
};

// MODE field of satp or vsatp, and of hgatp, as the block decodes it. Values
// that the build does not translate are Bare. The HYP build translates Sv57
// and Sv57x4 only with hyp_sv57 (release 1.1), and takes them as Bare without.
Mode first_stage_mode(uint64_t satp, Build build, bool hyp_sv57);
Mode g_stage_mode(uint64_t hgatp, bool hyp_sv57);

struct XlateReq {
  uint8_t  tag = 0;
  uint64_t vaddr = 0;
  Access   access = Access::Load;
  bool     priv_u = false;
  bool     virt = false;
  bool     hlvx = false;
};

struct XlateRsp {
  uint8_t  tag = 0;
  bool     fault = false;
  uint64_t paddr = 0;
  uint8_t  cause = 0;
  uint64_t tval = 0;
  uint64_t tval2 = 0;
  bool     implicit = false;
};

// Everything but the tag
bool same_answer(const XlateRsp& a, const XlateRsp& b);
std::string to_string(const XlateRsp& rsp);
std::string to_string(const XlateReq& req);

// AtomicCompare that a walk issues to set A or D
struct PteUpdate {
  uint64_t addr = 0;
  uint64_t compare = 0;
  uint64_t swap = 0;
};

enum class Stage : uint8_t { First, G };

// One PTE read. For a G-stage read, gpa is the guest physical address being
// translated, and table the VS level whose PTE it holds, or -1 for the
// address of the access itself.
struct WalkStep {
  uint64_t addr = 0;
  uint64_t value = 0;
  Stage    stage = Stage::First;
  int      level = 0;
  int      table = -1;
  uint64_t gpa = 0;
};

struct WalkResult {
  XlateRsp rsp;
  std::vector<PteUpdate> updates;            // in issue order
  std::vector<WalkStep> steps;               // every PTE read, in order

  // Attributes of the translation. page_shift is the first-stage leaf, the
  // G-stage leaf under a Bare VS-stage, or 64 when no stage translates. With
  // a fault it is the region of the first-stage PTE that faulted.
  uint64_t vaddr = 0;
  bool     virt = false;
  uint16_t asid = 0;
  uint16_t vmid = 0;
  bool     global = false;
  unsigned page_shift = 12;
  unsigned g_page_shift = 12;                // G-stage leaf, 64 for Bare
  uint64_t gpa = 0;                          // guest physical address (V=1)
};

struct CheckResult {
  bool ok = true;
  std::string message;
};

// =============================================================================
// Shootdown types
// =============================================================================

enum class SdKind : uint8_t { Addr = 0, Asid = 1, Gpa = 2, Vmid = 3, All = 4 };

constexpr uint8_t ST_NONE    = 0;
constexpr uint8_t ST_DONE    = 1;
constexpr uint8_t ST_SKIPPED = 2;
constexpr uint8_t ST_TIMEOUT = 3;

constexpr unsigned SD_TARGETS       = 128;
constexpr unsigned SD_CLUSTER_HARTS = 16;
constexpr unsigned SD_MAX_ACTIONS   = 8;
constexpr unsigned SD_MAX_PAGES     = 512;
constexpr uint64_t SD_STATUS_OFFSET = 128;
constexpr uint64_t SD_RECORD_OFFSET = 160;

// Payload action, one field per field of the 16-byte format
struct Action {
  uint8_t  kind = 0;
  bool     scope_vs = false;
  bool     use_asid = false;
  bool     every = false;
  uint16_t pages = 0;
  uint16_t asid = 0;
  uint16_t vmid = 0;
  uint64_t address = 0;
};

void encode_action(const Action& action, uint8_t bytes[16]);
Action decode_action(const uint8_t bytes[16]);

// Payload tables in memory, action i at base + 16 * i
void write_payload(SparseMem& mem, uint64_t base, const std::vector<Action>& actions);
std::vector<Action> read_payload(const SparseMem& mem, uint64_t base, unsigned count);

bool action_malformed(const Action& action, Build build);

// The action as executed: a malformed one becomes ALL with every set
Action executed_action(const Action& action, Build build);

// Target mask bit 16 * cluster + hart
using TargetMask = std::array<uint64_t, 2>;

bool target_bit(const TargetMask& mask, unsigned target);
void set_target(TargetMask& mask, unsigned target);

struct SdRequest {
  TargetMask targets{};
  std::vector<Action> actions;
  bool       payload_error = false;        // the payload read is answered with an error
};

// Allowed statuses of every target as a mask of 1 << status
struct SdExpect {
  uint16_t seq = 0;
  std::array<uint8_t, SD_TARGETS> allowed{};
  bool     malformed = false;
  bool     payload_error = false;
};

uint8_t status_of(const uint8_t vector[32], unsigned target);

// Expected statuses without model state. Harts in changed_mask had their
// ONLINE bit changed while the request was in flight.
SdExpect expect_statuses(const SdRequest& request, Build build, unsigned num_harts, unsigned cluster_id,
                         uint32_t online_mask, uint32_t changed_mask, bool allow_local_timeout);

// Status vector and completion record against an expectation
CheckResult check_completion(const SdExpect& expected, const uint8_t status[32], const uint8_t record[16]);

// Doorbell refusal reason, 0 when accepted. Reason 2 wins over 3, and 3 over 1.
uint8_t doorbell_refusal(const SdRequest& request, unsigned num_harts, unsigned cluster_id,
                         unsigned slots_in_use);

// =============================================================================
// Remote targets
// =============================================================================

// What the initiating cluster received from one remote cluster for a request,
// as a mask of the outcomes its targets may show. Both bits are set where the
// ACK arrived close to SD_TIMEOUT.
constexpr uint8_t REMOTE_ACK     = 1;          // statuses from the ACK's word
constexpr uint8_t REMOTE_TIMEOUT = 4;          // no answer before SD_TIMEOUT

struct RemoteOutcome {
  uint8_t  outcomes = REMOTE_TIMEOUT;
  uint32_t ack_status = 0;                     // 2 bits per hart, as in the ACK
};

// Narrows the allowed statuses of the targets of one remote cluster
void expect_remote(SdExpect& expected, const SdRequest& request, unsigned cluster,
                   const RemoteOutcome& outcome);

// Status word of an ACK from a cluster whose online harts are online_mask
uint32_t ack_status_word(uint32_t harts, uint32_t online_mask);

// =============================================================================
// Model
// =============================================================================

// Translation registers whose ASID or VMID software may reuse
enum class Register : uint8_t { Satp, Vsatp, Hgatp };

// Reference model of one cluster over the memory behind the AXI port. Page
// table writes are told to the model after they are made, and shootdown
// requests when their doorbell is accepted and when their completion record
// is seen. The journal of the initial table build should be dropped, or its
// empty tables count as older answers. Cached entries are not tagged with the
// root, so an ASID or VMID keeps one root table unless its reuse is told.
class PtModel {
 public:
  PtModel(SparseMem& mem, Build build, unsigned num_harts, unsigned cluster_id);

  // ---------------------------------------------------------------------------
  // Translation against the current memory, without writing it
  // ---------------------------------------------------------------------------
  WalkResult walk(const HartCtx& ctx, const XlateReq& req) const;

  // A response is accepted when it equals the current answer, or the answer of
  // older page tables that no completed shootdown has covered for this hart.
  // accept_stamp is stamp() when the request was accepted. An offline period
  // clears the hart only for requests accepted after it ended, because a hart
  // answers the requests it had accepted before it clears its TLBs. live is the
  // hart's context when the answer is seen. When its tables differ from the
  // request's under the same ASID or VMID, a translation that the live tables
  // give, or gave to a TLB entry, is accepted too, but never their fault.
  CheckResult check_response(unsigned hart, const HartCtx& ctx, const XlateReq& req,
                             const XlateRsp& rsp, uint64_t accept_stamp = ~uint64_t{0},
                             const HartCtx* live = nullptr) const;

  // The same with every context that the hart's inputs held while the block
  // may still see it as live. Each one is taken as the live context in turn.
  CheckResult check_response(unsigned hart, const HartCtx& ctx, const XlateReq& req,
                             const XlateRsp& rsp, uint64_t accept_stamp,
                             const std::vector<HartCtx>& live) const;

  // The A and D bits of a walk's updates are set in memory
  CheckResult check_updates(const std::vector<PteUpdate>& updates) const;

  // ---------------------------------------------------------------------------
  // Software events
  // ---------------------------------------------------------------------------
  // With walks_idle the harness promises that no translation request was
  // outstanding while the writes were made. Old values that no cache can
  // hold (invalid PTEs, leaves without A) are then not accepted as answers.
  void note_table_change(const std::vector<PteWrite>& writes, bool walks_idle = false);
  void note_table_change(PtBuilder& builder, bool walks_idle = false) {
    note_table_change(builder.take_journal(), walks_idle);
  }
  void note_online(uint32_t online_mask);
  void note_reset();

  // Every hart whose register held old_value now holds new_value, which has
  // the same ASID or VMID and other tables (for vsatp, of the guest with
  // vmid). Until a request issued after this call has removed the TLB and
  // walk-cache entries of that tag for a hart, the hart's requests of
  // new_value may also return translations of old_value.
  void note_context_reuse(Register reg, uint64_t old_value, uint64_t new_value, uint16_t vmid = 0);

  // ---------------------------------------------------------------------------
  // Shootdown
  // ---------------------------------------------------------------------------
  // Harts in returning_mask had their ONLINE bit set again but may still be
  // going offline, so they may be done or skipped
  int note_doorbell(const SdRequest& request, uint32_t returning_mask = 0);
  uint16_t sequence(int request) const;
  SdExpect expect(int request) const;

  // Checks the status vector and record, then applies the request's coverage
  CheckResult note_completion(int request, const uint8_t status[32], const uint8_t record[16]);

  // Local targets may also time out (a short SD_TIMEOUT)
  bool allow_local_timeout = false;

  // Sv57 (V=0 and VS-stage) and Sv57x4 (G-stage) in the HYP build, as in
  // release 1.1. Clear for release 1.0, where both are taken as Bare.
  bool hyp_sv57 = false;

  // ---------------------------------------------------------------------------
  // Inter-cluster requests
  // ---------------------------------------------------------------------------
  // Outcome of one remote cluster's targets of a local request. Without one
  // the targets time out.
  void note_remote_outcome(int request, unsigned cluster, const RemoteOutcome& outcome);

  // A request from another cluster to this cluster's harts takes no sequence
  // number. Its ACK's status word is checked like a status vector, and the
  // request's coverage applies from the ACK on.
  int note_remote_request(const SdRequest& request);
  CheckResult note_remote_ack(int request, uint32_t status_word);

  Build build() const { return build_; }
  unsigned num_harts() const { return num_harts_; }
  unsigned cluster_id() const { return cluster_id_; }
  uint32_t online() const { return online_; }
  uint64_t stamp() const { return stamp_; }

 private:
  // Old values of reverted PTEs, each with the diff it came from
  struct Overlay {
    struct Entry {
      uint64_t value;
      size_t   diff;
    };
    std::map<uint64_t, Entry> entries;
    const Entry* find(uint64_t addr) const;
  };

  struct Diff {
    std::vector<PteWrite> writes;
    uint64_t stamp = 0;
    bool     walks_idle = false;
  };

  struct Request {
    SdRequest request;
    std::vector<Action> executed;
    uint16_t seq = 0;
    uint64_t issue_stamp = 0;
    size_t   diff_count = 0;
    uint32_t online_at_doorbell = 0;
    uint32_t returning_at_doorbell = 0;
    bool     completed = false;
    uint64_t complete_stamp = 0;
    std::array<uint8_t, SD_TARGETS> status{};
    bool     remote_origin = false;
    std::map<unsigned, RemoteOutcome> remote;
  };

  struct Reuse {
    Register reg = Register::Satp;
    uint64_t old_value = 0;
    uint64_t new_value = 0;
    uint16_t vmid = 0;
    uint64_t stamp = 0;
  };

  void close_request(Request& request);

  WalkResult walk_with(const HartCtx& ctx, const XlateReq& req, const Overlay* overlay) const;
  bool stale_covered(unsigned hart, const WalkResult& stale, const WalkStep& step, size_t diff,
                     uint64_t accept_stamp) const;
  bool hart_flushed_after(unsigned hart, uint64_t stamp, uint64_t accept_stamp) const;
  bool tlb_cleared_by(const Request& request, unsigned hart, const WalkResult& stale) const;
  bool reuse_applies(const Reuse& reuse, const HartCtx& ctx, const XlateReq& req, HartCtx& older) const;
  bool reuse_covered(unsigned hart, const Reuse& reuse, const WalkResult& stale, uint64_t accept_stamp) const;
  bool earlier_mode_answer(const std::vector<size_t>& reuses, const XlateReq& req, const WalkResult& old) const;
  bool cache_and_tlb_cleared(unsigned hart, const WalkResult& stale, uint64_t accept_stamp,
                             const std::function<bool(const Request&)>& late_enough,
                             const std::function<bool(const Action&)>& removes_cache_entry) const;
  bool live_tables(const HartCtx& ctx, const HartCtx& live, const XlateReq& req, HartCtx& shared) const;
  bool first_stage_translates(uint64_t satp) const {
    return first_stage_mode(satp, build_, hyp_sv57) != Mode::Bare;
  }
  bool g_stage_translates(uint64_t hgatp) const { return g_stage_mode(hgatp, hyp_sv57) != Mode::Bare; }
  bool local_target(const Request& request, unsigned hart) const;
  bool any_local_target(const Request& request) const;

  SparseMem& mem_;
  Build      build_;
  unsigned   num_harts_;
  unsigned   cluster_id_;
  uint32_t   online_;
  uint16_t   next_seq_ = 1;
  uint64_t   stamp_ = 0;

  std::vector<Diff> diffs_;
  std::vector<Request> requests_;
  std::vector<Reuse> reuses_;

  // Diffs before the horizon are covered everywhere by an ALL request
  size_t horizon_ = 0;

  // Offline periods per hart; the TLBs are empty when the hart comes back
  struct OfflinePeriod {
    uint64_t offline_stamp = 0;
    uint64_t online_stamp = 0;
  };
  std::vector<uint64_t> online_change_stamp_;
  std::vector<uint64_t> offline_since_;
  std::vector<std::vector<OfflinePeriod>> offline_periods_;
};

}  // namespace model
