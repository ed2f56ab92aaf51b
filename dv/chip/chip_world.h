// =============================================================================
// chip_world.h : shared memory, translation checks and shootdown requests
// =============================================================================

#pragma once

#include <array>
#include <deque>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "chip_env.h"
#include "pt_builder.h"
#include "pt_model.h"
#include "sparse_mem.h"
#include "tb_apb.h"
#include "tb_axi.h"

namespace chip {

// =============================================================================
// Register map
// =============================================================================

constexpr uint32_t kRegId         = 0x000;
constexpr uint32_t kRegBuild      = 0x004;
constexpr uint32_t kRegOnline     = 0x008;
constexpr uint32_t kRegSdTimeout  = 0x00C;
constexpr uint32_t kRegErrStatus  = 0x010;
constexpr uint32_t kRegErrLo      = 0x014;
constexpr uint32_t kRegErrHi      = 0x018;
constexpr uint32_t kRegCmdPage    = 0x1000;
constexpr uint32_t kCmdPageStride = 64;
constexpr uint32_t kCmdPayloadLo  = 0x00;
constexpr uint32_t kCmdPayloadHi  = 0x04;
constexpr uint32_t kCmdTarget0    = 0x08;
constexpr uint32_t kCmdDoorbell   = 0x18;
constexpr uint32_t kCmdStatus     = 0x1C;
constexpr uint32_t kIdValue       = 0x50544C42;

// BUILD[31:24] and the Sv57 bits of each build
constexpr uint32_t kBuildRelease  = 0x11;
constexpr uint32_t kBuildSv57     = 1u << 1;
constexpr uint32_t kBuildSv57x4   = 1u << 2;

// Error log kinds, and the late ACK reason of a timed-out request
constexpr int kErrTimeout = 4;
constexpr int kErrLateAck = 8;
constexpr int kLateNoTracker = 1;
constexpr int kLateTimedOut = 3;

// Memory layout
constexpr uint64_t kTablePool     = 0x8000'0000;
constexpr uint64_t kTablePoolSize = 0x1000'0000;
constexpr uint64_t kPayloadArea   = 0x7000'0000;
constexpr uint64_t kStaticVa      = 0x4000'0000;
constexpr uint64_t kStaticPa      = 0x9000'0000;
constexpr uint64_t kTrackedVa     = 0x5000'0000;
constexpr uint64_t kFramePool     = 0xA000'0000;

// Guest memory of the HYP build: static and tracked guest pages, their guest
// physical pages, and the backing frames of the static ones
constexpr uint64_t kGuestStaticVa  = 0x6000'0000;
constexpr uint64_t kGuestTrackedVa = 0x6010'0000;
constexpr uint64_t kGuestStaticGpa = 0x2000'0000;
constexpr uint64_t kGuestGpaPool   = 0x2020'0000;
constexpr int      kGuestGpaSlots  = 512;
constexpr uint64_t kGuestStaticPa  = 0x9100'0000;
constexpr uint64_t kGuestTableGpa  = 0x1'0000'0000;

// Key of a tracked page: the virtual page, with this bit for a V=1 translation
constexpr uint64_t kGuestKey = uint64_t{1} << 63;
inline bool is_guest(uint64_t key) { return key & kGuestKey; }
inline uint64_t page_va(uint64_t key) { return key & ~kGuestKey; }

#ifdef TB_NATIVE
constexpr model::Build kBuild = model::Build::Native;
#else
constexpr model::Build kBuild = model::Build::Hyp;
#endif

inline uint32_t cmd_reg(int hart, uint32_t offset) { return kRegCmdPage + kCmdPageStride * hart + offset; }
inline int target_of(int cluster, int hart) { return 16 * cluster + hart; }

using StatusMask = std::array<uint8_t, model::SD_TARGETS>;

inline uint8_t status_bit(int status) { return static_cast<uint8_t>(1u << status); }

// =============================================================================
// Shootdown request as tracked by the harness
// =============================================================================

struct Request {
  int      cluster = 0;
  int      hart = 0;
  uint64_t base = 0;
  uint64_t epoch = 0;           // reset count of the initiating cluster
  int      order = 0;           // doorbell order within its cluster and epoch
  model::TargetMask targets{};
  std::vector<model::Action> actions;
  bool     malformed = false;   // an action executes as ALL with every set
  std::map<uint64_t, int> pages;  // tracked page and the generation it was remapped to

  bool     answered = false;
  bool     accepted = false;
  uint16_t seq = 0;
  uint64_t doorbell_cycle = 0;
  StatusMask allowed{};

  bool     status_seen = false;
  uint8_t  status[32] = {};
  bool     complete = false;
  bool     abandoned = false;   // initiating cluster reset before completion
  uint64_t complete_cycle = 0;
  uint8_t  record[16] = {};

  std::function<void(Request&)> on_complete;

  int status_of(int target) const { return status[target / 4] >> (2 * (target % 4)) & 3; }
  uint64_t latency() const { return complete_cycle - doorbell_cycle; }
};

// =============================================================================
// World
// =============================================================================

class ChipWorld {
 public:
  // The environment owns the world, so its checks run after the test body too
  static ChipWorld& create(ChipEnv& env);
  explicit ChipWorld(ChipEnv& env);

  ChipEnv& env;
  model::SparseMem mem;
  model::PtBuilder builder;
  std::unique_ptr<model::PtModel> model;
  int space = -1;
  uint16_t asid = 1;

  // Resets every cluster, checks ID and BUILD, and maps the static pages
  void start(int static_pages = 16);

  // Two-stage guest space on every hart, HYP build only: VS-stage tables
  // under the guest ASID, G-stage tables under the VMID
  void start_guest(int static_pages = 8);
  bool guest = false;
  int g_space = -1;
  int vs_space = -1;
  uint16_t guest_asid = 2;
  uint16_t vmid = 6;
  std::vector<uint64_t> guest_static_pages;

  // Pages never remapped, checked against the model
  std::vector<uint64_t> static_pages;

  // Pages remapped by the tests: every generation's frame, oldest first, by key
  std::map<uint64_t, std::vector<uint64_t>> tracked;
  uint64_t track(int index);
  int remap(uint64_t page);

  // A tracked V=1 page maps its guest virtual page to a guest physical page
  // and that to a frame. A remap either moves the VS-stage leaf to a fresh
  // guest physical page or points the G-stage leaf at a fresh frame.
  uint64_t track_guest(int index);
  std::map<uint64_t, uint64_t> guest_gpa;
  uint64_t gpa_of(uint64_t key) const { return guest_gpa.at(key); }
  int generation(uint64_t page) const { return static_cast<int>(tracked.at(page).size()) - 1; }
  int floor_of(int cluster, int hart, uint64_t page, uint64_t accept_cycle) const;

  // Translation traffic and probes. With the guest space up, half the traffic
  // is V=1, and a part of it goes to the tracked pages listed for traffic.
  void start_traffic(double rate, uint32_t clusters = 0xFF);
  std::vector<uint64_t> traffic_tracked;
  void stop_traffic(uint32_t clusters = 0xFF);
  void probe(int cluster, int hart, uint64_t va);
  void probe_targets(const Request& request);
  void drain(uint64_t limit = 40000);
  uint64_t probes_answered = 0;
  uint64_t responses_checked = 0;
  uint64_t guest_checked = 0;
  uint64_t guest_tracked_checked = 0;

  // Registers, blocking
  tb::ApbResult apb_read(int cluster, uint32_t addr);
  tb::ApbResult apb_write(int cluster, uint32_t addr, uint32_t data);
  std::vector<uint64_t> read_errlog(int cluster);
  void set_timeout(uint32_t cycles);

  // HELLO from the cluster delivered to every peer and answered, since its last reset
  bool links_up(int cluster) const;
  void wait_links(uint32_t clusters = 0xFF, uint64_t limit = 4000);

  // Shootdowns; ring only posts the accesses
  std::deque<Request> requests;
  int ring(int cluster, int hart, const model::TargetMask& targets, const std::vector<model::Action>& actions,
           const std::map<uint64_t, int>& pages = {});
  void wait_doorbell(int index, uint64_t limit = 2000);
  void wait_complete(int index, uint64_t limit = 40000);
  void wait_all(uint64_t limit = 40000);
  bool outstanding() const;

  static model::Action addr_action(uint64_t va, unsigned pages = 1);

  // Whether an action, as the build executes it, removes the translation of a
  // tracked page: the V=0 one in the address space's ASID, or the V=1 one in the
  // guest's ASID and VMID through its current guest physical page
  bool covers(const model::Action& action, uint64_t page) const;

  // REQ messages delivered whole, each checked against its request
  uint64_t reqs_checked = 0;
  model::TargetMask every_hart(uint32_t clusters = 0xFF) const;

  // Floors of every tracked page on the harts of a request's targets
  void apply_floors(const Request& request);

 private:
  struct Floor {
    uint64_t cycle;
    int      cluster;
    int      hart;
    uint64_t page;
    int      gen;
  };

  std::string check(int cluster, const tb::Accepted& record, const tb::XlateRsp& rsp);
  void on_write(int cluster, const tb::WriteEvent& event);
  void check_req(const Message& message);
  void on_reset(int cluster);

  std::vector<Floor> floors_;
  uint64_t next_payload_ = kPayloadArea;
  uint64_t next_frame_ = kFramePool;
  int next_gpa_ = 0;
  std::array<uint16_t, kClusters> next_seq_{};
  std::array<int, kClusters> next_order_{};
};

}  // namespace chip
