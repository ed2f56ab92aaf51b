// =============================================================================
// tests_random.cpp : random shootdowns and reconfiguration under traffic
// =============================================================================

#include <algorithm>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;
using model::SdKind;

namespace tb {
void watch_sv57_points(World& world);
}  // namespace tb

namespace {

constexpr uint32_t kRegPartVs          = 0x044;
constexpr uint32_t kRegPartG           = 0x048;
constexpr uint32_t kRegPartNest        = 0x04C;
constexpr uint32_t kRegPartStride      = 16;
constexpr uint32_t kRegPartVsDefault   = 0x080;
constexpr uint32_t kRegPartGDefault    = 0x084;
constexpr uint32_t kRegPartNestDefault = 0x088;
constexpr int      kPartCount          = 4;

constexpr uint64_t kPageBytes = 0x1000;

uint64_t level_size(int level) { return uint64_t(1) << model::level_shift(level); }

// =============================================================================
// Address spaces
// =============================================================================

struct Leaf {
  uint64_t va = 0;       // guest physical address for a G-stage leaf
  int      level = 0;
  bool     global = false;
};

struct Space {
  int      id = -1;
  Mode     mode = Mode::Sv39;
  uint16_t asid = 0;
  int      guest = -1;
  std::vector<Leaf> leaves;
};

struct Guest {
  int      g_space = -1;
  Mode     mode = Mode::Sv48x4;
  uint16_t vmid = 0;
  std::vector<Leaf> leaves;
  std::vector<int> vs;
};

// Events drawn in the main loop
constexpr unsigned kShootdowns = 1;
constexpr unsigned kContexts   = 2;
constexpr unsigned kOffline    = 4;
constexpr unsigned kPartitions = 8;
constexpr unsigned kAxiConfig  = 16;
constexpr unsigned kReuse      = 32;
constexpr unsigned kEveryEvent = 63;

struct Knobs {
  uint64_t cycles = 20000;
  int      max_outstanding = 6;
  int      resets = 0;
  unsigned events = kEveryEvent;
  bool     walker_bound = false;
};

// Counts printed at the end of a run
struct Tally {
  uint64_t requests = 0;
  uint64_t actions = 0;
  uint64_t offline = 0;
  uint64_t context = 0;
  uint64_t reuses = 0;
  uint64_t partition = 0;
  uint64_t base_moves = 0;
  uint64_t resets = 0;
  uint64_t mode_changes = 0;
  int      most_in_flight = 0;
};

// A request left unanswered this long while its hart keeps answering others is
// starved. Every port can hold 8 misses and the walker serves 8 at a time, so
// the limit grows with the harts that share it.
constexpr uint64_t kMaxAge = 3000 * kNumHarts;

// Answering every miss once traffic stops
constexpr uint64_t kDrainLimit = 15000 * kNumHarts;

// Send-back bound. After the second send-back the hart opens no new window
// until the request is answered, so the request waits at most for the rest of
// the current window (64 cycles of joining and a sweep hold of about 270
// cycles, taken as 300, for each request in flight), then for a walker slot,
// its own walk and one restart after a failed A/D update, each walk at most 24
// PTE reads at the slowest memory latency of the run plus 16 cycles of
// handshakes.
constexpr uint64_t kJoinCycles    = 64;
constexpr uint64_t kSweepHold     = 300;
constexpr uint64_t kWalkReads     = 24;
constexpr uint64_t kReadHandshake = 16;
constexpr uint64_t kWalks         = 3;

void check_ages(Env& env) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      const uint64_t oldest = env.core(hart, port).oldest_accept();
      if (oldest != ~uint64_t(0) && env.cycle() - oldest > kMaxAge) {
        env.fail(format("hart %d %s request accepted at %llu still unanswered after %llu cycles", hart,
                        port == kItlb ? "ITLB" : "DTLB", (unsigned long long)oldest, (unsigned long long)kMaxAge));
      }
    }
  }
}

// =============================================================================
// Random run
// =============================================================================

class RandomRun {
 public:
  RandomRun(World& target, const Knobs& settings) : world(target), env(target.env), knobs(settings) {}

  World& world;
  Env&   env;
  Knobs  knobs;
  Tally  tally;
  bool   hyp = false;
  bool   sv57 = false;
  int    slowest_read = 0;

  std::vector<Space> spaces;          // V=0 and VS-stage spaces
  std::vector<int>   plain;           // indices of the V=0 spaces
  std::vector<Guest> guests;

  int current_plain[kNumHarts] = {};
  int current_guest[kNumHarts] = {};
  int current_vs[kNumHarts] = {};      // -1 for vsatp Bare
  uint64_t back_online[kNumHarts] = {};
  int since_everything = 0;

  void build();
  void start_traffic();
  void stop_traffic();
  void randomize_axi();
  void run();
  void finish();

  // Events
  void shootdown();
  void single_page_shootdown();
  void switch_context();
  void toggle_offline();
  void service_online();
  void reprogram_partition();
  void reset_in_flight();
  void reuse_tag();
  bool frozen(int guest) const;

  XlateReq draw(int hart, int port);

  uint64_t fresh_pa(int level);
  uint64_t leaf_flags(bool guest_stage, bool global);
  void add_plain(Mode mode, uint16_t asid);
  void add_guest(Mode mode, uint16_t vmid, const std::vector<std::pair<Mode, uint16_t>>& vs_spaces);
  void fill_first_stage(Space& space, bool virt);
  void point(int hart);
  const std::vector<Leaf>& guest_leaves(int hart) const;
  Mode other_mode(Mode mode);

  // Table changes, each returning an action that covers it
  Action change_plain(Space& space, bool pointer = false);
  Action change_vs(Space& space);
  Action change_g(Guest& guest, bool pointer = false);
  uint64_t new_leaf(uint64_t old, const Leaf& leaf, const Guest* owner, bool g_stage);
  void move_table(int space, uint64_t va, int level);
  Action addr_covering(const Leaf& leaf);
  Action everything() const;
  void write_partition(uint32_t addr, uint32_t value, uint32_t expected);

 private:
  uint64_t next_pa_[5] = {};
  uint32_t part_ctrl_[kPartCount] = {};

  // The last reuse, whose shootdown must complete before the next one
  int reuse_ring_ = -1;
  int reused_guest_ = -1;
  uint64_t next_table_base_ = 0x2'0000'0000;
};

uint64_t RandomRun::fresh_pa(int level) {
  static const uint64_t kBase[5] = {0x10'0000'0000ull, 0x20'0000'0000ull, 0x40'0000'0000ull,
                                    0x80'0000'0000ull * 4, uint64_t(1) << 48};
  const uint64_t size = level_size(level);
  const uint64_t limit = level == 4 ? 128 : 0x10000;
  return kBase[level] + (next_pa_[level]++ % limit) * size;
}

uint64_t RandomRun::leaf_flags(bool guest_stage, bool global) {
  using namespace model;
  static const uint64_t kPerms[] = {PTE_R | PTE_W | PTE_X, PTE_R | PTE_W | PTE_X, PTE_R | PTE_W, PTE_R | PTE_X,
                                    PTE_R, PTE_X};
  if (global) return PTE_LEAF_RWX | PTE_G;
  uint64_t flags = PTE_V | PTE_A | PTE_D | kPerms[env.random(0, 5)];
  if (guest_stage || env.chance(0.4)) flags |= PTE_U;
  if (guest_stage && env.chance(0.7)) flags |= PTE_R | PTE_W | PTE_X;
  if (env.chance(0.1)) flags &= ~PTE_A;
  if (env.chance(0.15)) flags &= ~PTE_D;
  return flags;
}

// Leaves of every size on few L2 sets, so the working set overflows the TLBs
void RandomRun::fill_first_stage(Space& space, bool virt) {
  model::PtBuilder& builder = world.builder;
  const int levels = static_cast<int>(model::mode_levels(space.mode));
  Guest* guest = virt ? &guests[space.guest] : nullptr;

  // Guest physical targets of VS leaves
  auto guest_target = [&](int level) -> uint64_t {
    const Leaf& g = guest->leaves[env.random(0, guest->leaves.size() - 1)];
    const uint64_t g_size = level_size(g.level);
    const uint64_t size = level_size(level);
    if (size >= g_size) return g.va & ~(size - 1);
    return g.va + env.random(0, g_size / size - 1) * size;
  };
  auto add = [&](uint64_t va, int level, bool global) {
    const uint64_t target = virt ? guest_target(level) : fresh_pa(level);
    builder.map(space.id, va, target, level, leaf_flags(false, global));
    space.leaves.push_back(Leaf{va, level, global});
  };

  const int small = virt ? 48 : 96;
  for (int i = 0; i < small; ++i) add(0x1000'0000 + (i % 4) * kPageBytes + uint64_t(i / 4) * 0x10'0000, 0, false);
  for (int i = 0; i < (virt ? 4 : 8); ++i) add(0x4000'0000 + uint64_t(i) * 0x800'0000, 1, false);
  for (int i = 0; i < (virt ? 1 : 3); ++i) add(0x10'0000'0000 + uint64_t(i) * 0x4000'0000, 2, false);
  if (levels >= 4 && !virt) add(0x100'0000'0000, 3, false);
  if (levels >= 5) add(uint64_t(1) << 48, 4, false);

  // Global pages, the same in every V=0 space
  if (!virt) {
    for (int i = 0; i < 8; ++i) {
      const uint64_t va = 0x30'0000'0000 + i * kPageBytes;
      builder.map(space.id, va, 0x9000'0000 + i * kPageBytes, 0, model::PTE_LEAF_RWX | model::PTE_G);
      space.leaves.push_back(Leaf{va, 0, true});
    }
    builder.map(space.id, 0x30'4000'0000, 0x9040'0000, 1, model::PTE_LEAF_RWX | model::PTE_G);
    space.leaves.push_back(Leaf{0x30'4000'0000, 1, true});
  }
}

void RandomRun::add_plain(Mode mode, uint16_t asid) {
  Space space;
  space.id = world.builder.new_space(mode);
  space.mode = mode;
  space.asid = asid;
  spaces.push_back(space);
  plain.push_back(static_cast<int>(spaces.size() - 1));
  fill_first_stage(spaces.back(), false);
}

// Guest memory: 2 MiB pages at 1 GiB, 4 KiB pages at 1.5 GiB, a 1 GiB page at 2 GiB
void RandomRun::add_guest(Mode mode, uint16_t vmid, const std::vector<std::pair<Mode, uint16_t>>& vs_spaces) {
  model::PtBuilder& builder = world.builder;
  Guest guest;
  guest.g_space = builder.new_space(mode);
  guest.mode = mode;
  guest.vmid = vmid;
  auto add = [&](uint64_t gpa, int level) {
    builder.map(guest.g_space, gpa, fresh_pa(level), level, leaf_flags(true, false));
    guest.leaves.push_back(Leaf{gpa, level, false});
  };
  for (int i = 0; i < 16; ++i) add(0x4000'0000 + uint64_t(i) * 0x20'0000, 1);
  for (int i = 0; i < 96; ++i) add(0x6000'0000 + uint64_t(i) * kPageBytes, 0);
  add(0x8000'0000, 2);
  if (mode != Mode::Sv39x4) add(0x100'0000'0000, 3);
  if (mode == Mode::Sv57x4) add(uint64_t(1) << 48, 4);
  guests.push_back(guest);

  const int index = static_cast<int>(guests.size() - 1);
  uint64_t table_base = 0x1'0000'0000;
  for (const auto& [vs_mode, asid] : vs_spaces) {
    Space space;
    space.id = builder.new_space(vs_mode, guest.g_space, table_base);
    table_base += 0x100'0000;
    space.mode = vs_mode;
    space.asid = asid;
    space.guest = index;
    spaces.push_back(space);
    guests[index].vs.push_back(static_cast<int>(spaces.size() - 1));
    fill_first_stage(spaces.back(), true);
  }
}

void RandomRun::point(int hart) {
  HartCsr& csr = env.csr[hart];
  const Space& space = spaces[plain[current_plain[hart]]];
  csr.satp = world.builder.satp(space.id, space.asid);
  if (!hyp) return;
  const Guest& guest = guests[current_guest[hart]];
  csr.hgatp = world.builder.hgatp(guest.g_space, guest.vmid);
  if (current_vs[hart] < 0) {
    csr.vsatp = 0;
    return;
  }
  const Space& vs = spaces[guest.vs[current_vs[hart]]];
  csr.vsatp = world.builder.satp(vs.id, vs.asid);
}

// Pages of the hart's guest as its V=1 requests name them
const std::vector<Leaf>& RandomRun::guest_leaves(int hart) const {
  const Guest& guest = guests[current_guest[hart]];
  return current_vs[hart] < 0 ? guest.leaves : spaces[guest.vs[current_vs[hart]]].leaves;
}

// Another paged mode of the same stage for a reused ASID or VMID
Mode RandomRun::other_mode(Mode mode) {
  if (model::mode_is_guest(mode)) return mode == Mode::Sv57x4 ? Mode::Sv48x4 : Mode::Sv57x4;
  static const Mode kFirst[] = {Mode::Sv39, Mode::Sv48, Mode::Sv57};
  Mode next = mode;
  while (next == mode) next = kFirst[env.random(0, 2)];
  return next;
}

void RandomRun::build() {
  hyp = !env.native();

  // Sv57 and its mode changes join the mix once the model translates them
  sv57 = !hyp || world.model->hyp_sv57;
  if (hyp) {
    add_plain(Mode::Sv39, 1);
    add_plain(Mode::Sv48, 2);
    add_plain(Mode::Sv48, 3);
    add_guest(Mode::Sv48x4, 5, {{Mode::Sv48, 1}, {Mode::Sv39, 2}});
    add_guest(Mode::Sv39x4, 6, {{Mode::Sv48, 1}});
    add_guest(Mode::Sv48x4, 7, {{Mode::Sv48, 3}});
    if (sv57) {
      add_plain(Mode::Sv57, 4);
      add_guest(Mode::Sv57x4, 8, {{Mode::Sv57, 1}, {Mode::Sv48, 4}});
    }
  } else {
    add_plain(Mode::Sv39, 1);
    add_plain(Mode::Sv48, 2);
    add_plain(Mode::Sv57, 3);
    add_plain(Mode::Sv57, 4);
  }
  world.builder.take_journal();

  for (int hart = 0; hart < kNumHarts; ++hart) {
    current_plain[hart] = static_cast<int>(env.random(0, plain.size() - 1));
    if (hyp) {
      current_guest[hart] = static_cast<int>(env.random(0, guests.size() - 1));
      current_vs[hart] = static_cast<int>(env.random(0, guests[current_guest[hart]].vs.size() - 1));
    }
    point(hart);
    HartCsr& csr = env.csr[hart];
    csr.sum = env.chance(0.5);
    csr.mxr = env.chance(0.3);
    csr.adue = env.chance(0.5);
    csr.vsum = env.chance(0.5);
    csr.vmxr = env.chance(0.3);
    csr.hadue = env.chance(0.5);
  }
}

// =============================================================================
// Traffic
// =============================================================================

XlateReq RandomRun::draw(int hart, int port) {
  XlateReq req;
  req.access = port == kItlb ? kFetch : (env.chance(0.3) ? kStore : kLoad);
  req.virt = hyp && env.chance(knobs.walker_bound ? 0.8 : 0.4);
  const std::vector<Leaf>& leaves = req.virt ? guest_leaves(hart) : spaces[plain[current_plain[hart]]].leaves;

  // A few addresses that are unmapped or not sign extended
  if (env.chance(0.03)) {
    req.va = env.chance(0.5) ? 0x2000'0000 + env.random(0, 255) * kPageBytes : 0x8000'0000'0000'1000ull;
    return req;
  }
  // Mostly a few pages of each hart's own, so that hits are common. The misses
  // of all harts share one walker, so each hart misses less as harts are added.
  const size_t count = leaves.size();
  const bool hot = env.chance(1.0 - (knobs.walker_bound ? 3.2 : 0.6) / kNumHarts);
  const size_t index = hot ? (size_t(hart) * 7 + env.random(0, 11)) % count : env.random(0, count - 1);
  const Leaf& leaf = leaves[index];
  const uint64_t pages = std::min<uint64_t>(level_size(leaf.level) / kPageBytes, 64);
  req.va = leaf.va + env.random(0, pages - 1) * kPageBytes + env.random(0, 511) * 8;
  req.priv_u = env.chance(0.3);
  req.hlvx = req.virt && req.access == kLoad && env.chance(0.05);
  return req;
}

void RandomRun::start_traffic() {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      CorePort& core = env.core(hart, port);
      core.rate = 1.0;
      core.source = [this, hart, port](XlateReq& req) {
        req = draw(hart, port);
        return true;
      };
    }
  }
}

void RandomRun::stop_traffic() {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.core(hart, kItlb).source = nullptr;
    env.core(hart, kDtlb).source = nullptr;
  }
}

void RandomRun::randomize_axi() {
  AxiConfig& axi = env.axi().cfg;
  axi.latency_min = static_cast<int>(env.random(4, 40));
  axi.latency_max = axi.latency_min + static_cast<int>(env.random(0, 160));
  axi.ar_ready = 0.4 + 0.6 * double(env.random(0, 10)) / 10;
  axi.aw_ready = 0.4 + 0.6 * double(env.random(0, 10)) / 10;
  axi.w_ready = 0.4 + 0.6 * double(env.random(0, 10)) / 10;
  axi.r_gap = 0.05 * double(env.random(0, 6));
  axi.b_gap = 0.05 * double(env.random(0, 6));
  axi.interleave = env.chance(0.5);
  slowest_read = std::max(slowest_read, axi.latency_max);

  // Slow payload reads keep requests waiting while their command page moves on
  env.axi().slow.clear();
  if (env.chance(0.3)) env.axi().slow.push_back({kPayloadArea, kPayloadArea + 0x1000'0000, 300});
}

// =============================================================================
// Table changes
// =============================================================================

// New target of a leaf, or new permissions, or an invalid PTE. A VS leaf
// moves to another page of its guest.
uint64_t RandomRun::new_leaf(uint64_t old, const Leaf& leaf, const Guest* owner, bool g_stage) {
  const int choice = static_cast<int>(env.random(0, 9));
  if (leaf.global) {
    if (choice < 7 || !(old & model::PTE_V)) {
      return model::pte_make(fresh_pa(leaf.level), model::PTE_LEAF_RWX | model::PTE_G);
    }
    return choice < 9 ? old ^ model::PTE_W : 0;
  }
  if (choice < 6 || !(old & model::PTE_V)) {
    uint64_t target = fresh_pa(leaf.level);
    if (owner) {
      const Leaf& g = owner->leaves[env.random(0, owner->leaves.size() - 1)];
      const uint64_t size = level_size(leaf.level);
      target = size >= level_size(g.level) ? (g.va & ~(size - 1))
                                           : g.va + env.random(0, level_size(g.level) / size - 1) * size;
    }
    return model::pte_make(target, leaf_flags(g_stage, false));
  }
  if (choice < 9) {
    uint64_t value = old ^ (env.chance(0.5) ? model::PTE_W : model::PTE_X);
    if (!(value & (model::PTE_R | model::PTE_X)) || (value & model::PTE_W)) value |= model::PTE_R;
    return value;
  }
  return 0;
}

// A pointer PTE is moved to a copy of its table with one entry changed
void RandomRun::move_table(int space, uint64_t va, int level) {
  model::PtBuilder& builder = world.builder;
  const uint64_t pointer = builder.pte_addr(space, va, level);
  if (!pointer) return;
  const uint64_t old = world.mem.read64(pointer);
  if (!(old & model::PTE_V) || (old & (model::PTE_R | model::PTE_W | model::PTE_X))) return;
  const uint64_t from = model::pte_phys(old);
  const uint64_t to = builder.alloc_pages(1);
  for (uint64_t offset = 0; offset < kPageBytes; offset += 8) world.mem.write64(to + offset, world.mem.read64(from + offset));
  const uint64_t slot = to + ((va >> model::level_shift(level - 1)) & 0x1FF) * 8;
  const uint64_t entry = world.mem.read64(slot);
  if ((entry & model::PTE_V) && (entry & (model::PTE_R | model::PTE_X))) {
    builder.write_pte_at(slot, model::pte_make(fresh_pa(level - 1), entry & 0x3FF & ~model::PTE_G));
  }
  builder.write_pte_at(pointer, model::pte_make(to, model::PTE_V));
}

Action RandomRun::addr_covering(const Leaf& leaf) {
  const unsigned pages = env.chance(0.5) ? 1 + static_cast<unsigned>(env.random(0, 7))
                                         : 1 + static_cast<unsigned>(env.random(0, 511));
  const uint64_t size = level_size(leaf.level);

  // The range overlaps the leaf's page somewhere
  const uint64_t inside = leaf.va + (env.random(0, std::min<uint64_t>(size / kPageBytes, 1024) - 1) * kPageBytes);
  const uint64_t back = env.random(0, pages - 1) * kPageBytes;
  return World::addr_action(inside >= back ? inside - back : inside, pages);
}

Action RandomRun::everything() const {
  Action action;
  action.kind = static_cast<uint8_t>(SdKind::All);
  action.every = true;
  return action;
}

Action RandomRun::change_plain(Space& space, bool pointer) {
  Leaf leaf = space.leaves[env.random(0, space.leaves.size() - 1)];
  while (pointer && leaf.global) leaf = space.leaves[env.random(0, space.leaves.size() - 1)];
  const int kind = pointer ? 9 : static_cast<int>(env.random(0, 9));

  // Non-leaf change: only ASID and ALL actions cover the walk caches
  const int levels = static_cast<int>(model::mode_levels(space.mode));
  if (kind >= 8 && !leaf.global && leaf.level + 1 < levels) {
    move_table(space.id, leaf.va, static_cast<int>(env.random(leaf.level + 1, levels - 1)));
    if (env.chance(0.7)) return World::asid_action(space.asid);
    Action action;
    action.kind = static_cast<uint8_t>(SdKind::All);
    return action;
  }

  model::PtBuilder& builder = world.builder;
  const uint64_t value = new_leaf(builder.read_pte(space.id, leaf.va, leaf.level), leaf, nullptr, false);
  if (leaf.global) {
    for (int index : plain) builder.set_pte(spaces[index].id, leaf.va, leaf.level, value);
    return env.chance(0.8) ? addr_covering(leaf) : everything();
  }
  builder.set_pte(space.id, leaf.va, leaf.level, value);
  if (kind < 5) {
    Action action = addr_covering(leaf);
    if (env.chance(0.4)) {
      action.use_asid = true;
      action.asid = space.asid;
    }
    return action;
  }
  if (kind < 7) return World::asid_action(space.asid);
  Action action;
  action.kind = static_cast<uint8_t>(SdKind::All);
  return action;
}

Action RandomRun::change_vs(Space& space) {
  const Guest& guest = guests[space.guest];
  const Leaf& leaf = space.leaves[env.random(0, space.leaves.size() - 1)];
  model::PtBuilder& builder = world.builder;
  builder.set_pte(space.id, leaf.va, leaf.level,
                  new_leaf(builder.read_pte(space.id, leaf.va, leaf.level), leaf, &guest, false));
  switch (env.random(0, 3)) {
    case 0: {
      Action action = addr_covering(leaf);
      action.scope_vs = true;
      action.vmid = guest.vmid;
      if (env.chance(0.4)) {
        action.use_asid = true;
        action.asid = space.asid;
      }
      return action;
    }
    case 1:
      return World::asid_action(space.asid, true, guest.vmid);
    case 2: {
      Action action;
      action.kind = static_cast<uint8_t>(SdKind::All);
      action.scope_vs = true;
      action.vmid = guest.vmid;
      return action;
    }
    default: {
      Action action;
      action.kind = static_cast<uint8_t>(SdKind::Vmid);
      action.vmid = guest.vmid;
      return action;
    }
  }
}

Action RandomRun::change_g(Guest& guest, bool pointer) {
  const Leaf& leaf = guest.leaves[env.random(0, guest.leaves.size() - 1)];
  Action action;
  const int levels = static_cast<int>(model::mode_levels(guest.mode));
  if ((pointer || env.chance(0.2)) && leaf.level + 1 < levels) {
    move_table(guest.g_space, leaf.va, static_cast<int>(env.random(leaf.level + 1, levels - 1)));
    action.kind = static_cast<uint8_t>(SdKind::Vmid);
    action.vmid = guest.vmid;
    return action;
  }
  model::PtBuilder& builder = world.builder;
  builder.set_pte(guest.g_space, leaf.va, leaf.level,
                  new_leaf(builder.read_pte(guest.g_space, leaf.va, leaf.level), leaf, nullptr, true));
  if (env.chance(0.75)) {
    const Action range = addr_covering(leaf);
    action.kind = static_cast<uint8_t>(SdKind::Gpa);
    action.vmid = guest.vmid;
    action.every = env.chance(0.25);
    action.pages = range.pages;
    action.address = range.address;
    return action;
  }
  action.kind = static_cast<uint8_t>(SdKind::Vmid);
  action.vmid = guest.vmid;
  return action;
}

// =============================================================================
// Events
// =============================================================================

void RandomRun::shootdown() {
  if (world.outstanding_shootdowns() >= knobs.max_outstanding) return;

  // Initiator, often one whose earlier request is still in flight
  int initiator = static_cast<int>(env.random(0, kNumHarts - 1));
  if (env.chance(0.4)) {
    for (const Shootdown& shootdown : world.shootdowns) {
      if (!shootdown.completed) initiator = shootdown.initiator;
    }
  }

  const uint32_t all = world.all_harts_mask();
  uint32_t targets;
  switch (env.random(0, 9)) {
    case 0:
    case 1:
    case 2:
      targets = all;
      break;
    case 3:
      targets = 1u << initiator;
      break;
    default:
      targets = static_cast<uint32_t>(env.random(0, all));
  }
  if (env.chance(0.5)) targets |= 1u << initiator;

  // Every action follows a change that it is meant to cover
  std::vector<Action> actions;
  const int count = env.chance(0.5) ? 1 : static_cast<int>(env.random(2, 8));
  const bool sweep = ++since_everything >= 12 || env.chance(0.03);
  for (int index = 0; index < count; ++index) {
    const int which = static_cast<int>(env.random(0, hyp ? 9 : 5));
    if (which < 6) {
      actions.push_back(change_plain(spaces[plain[env.random(0, plain.size() - 1)]]));
      continue;
    }
    const int guest_index = static_cast<int>(env.random(0, guests.size() - 1));
    Guest& guest = guests[guest_index];
    if (frozen(guest_index)) {
      actions.push_back(change_plain(spaces[plain[env.random(0, plain.size() - 1)]]));
    } else if (which < 8) {
      actions.push_back(change_vs(spaces[guest.vs[env.random(0, guest.vs.size() - 1)]]));
    } else {
      actions.push_back(change_g(guest));
    }
  }
  if (sweep) {
    actions.back() = everything();
    targets = all;
    since_everything = 0;
  }
  world.commit_tables();

  const RingResult ring = world.ring(initiator, World::local_targets(targets), actions);
  if (!ring.accepted) env.fail(format("doorbell of hart %d refused", initiator));
  ++tally.requests;
  tally.actions += actions.size();
  if (env.options.verbose) {
    std::string kinds;
    for (const Action& action : actions) kinds += format(" %u%s", unsigned(action.kind), action.every ? "e" : "");
    env.note(format("request %u from hart %d to 0x%x at 0x%llx, kinds%s", unsigned(world.shootdowns[ring.index].seq),
                    initiator, targets, (unsigned long long)world.shootdowns[ring.index].base, kinds.c_str()));
  }
  tally.most_in_flight = std::max(tally.most_in_flight, world.outstanding_shootdowns());

  // The command page moves on while the request may still wait for its payload
  if (env.chance(0.4)) {
    const uint64_t decoy = world.alloc_payload();
    model::write_payload(world.mem, decoy, {everything()});
    bool refused = env.apb().write(cmd_reg(initiator, kCmdPayloadLo), static_cast<uint32_t>(decoy)).error;
    refused |= env.apb().write(cmd_reg(initiator, kCmdPayloadHi), static_cast<uint32_t>(decoy >> 32)).error;
    refused |= env.apb().write(cmd_reg(initiator, kCmdTarget0), static_cast<uint32_t>(env.random(0, all))).error;
    if (refused) env.fail(format("command page write of hart %d refused", initiator));
    ++tally.base_moves;
  }
}

// One leaf of a V=0 or VS-stage space changes, purged by one single-page ADDR
// action, so that windows often meet walks that are about to return
void RandomRun::single_page_shootdown() {
  if (world.outstanding_shootdowns() >= knobs.max_outstanding) return;
  model::PtBuilder& builder = world.builder;
  const bool guest = hyp && env.chance(0.6);
  const int guest_index = guest ? static_cast<int>(env.random(0, guests.size() - 1)) : -1;
  if (guest && frozen(guest_index)) return;
  Space& space = guest ? spaces[guests[guest_index].vs[env.random(0, guests[guest_index].vs.size() - 1)]]
                       : spaces[plain[env.random(0, plain.size() - 1)]];
  const Leaf leaf = space.leaves[env.random(0, space.leaves.size() - 1)];
  if (leaf.global) return;
  const uint64_t old = builder.read_pte(space.id, leaf.va, leaf.level);
  builder.set_pte(space.id, leaf.va, leaf.level, new_leaf(old, leaf, guest ? &guests[guest_index] : nullptr, false));
  world.commit_tables();

  const uint64_t span = std::min<uint64_t>(level_size(leaf.level) / kPageBytes, 512);
  Action action = World::addr_action(leaf.va + env.random(0, span - 1) * kPageBytes, 1);
  if (guest) {
    action.scope_vs = true;
    action.vmid = guests[guest_index].vmid;
  }
  const uint32_t all = world.all_harts_mask();
  const int initiator = static_cast<int>(env.random(0, kNumHarts - 1));
  const uint32_t targets = env.chance(0.5) ? all : static_cast<uint32_t>(env.random(1, all)) | 1u << initiator;
  const RingResult ring = world.ring(initiator, World::local_targets(targets), {action});
  if (!ring.accepted) env.fail(format("doorbell of hart %d refused", initiator));
  ++tally.requests;
  ++tally.actions;
  tally.most_in_flight = std::max(tally.most_in_flight, world.outstanding_shootdowns());
}

void RandomRun::switch_context() {
  const int hart = static_cast<int>(env.random(0, kNumHarts - 1));
  switch (env.random(0, hyp ? 4 : 2)) {
    case 0:
    case 1:
      current_plain[hart] = static_cast<int>(env.random(0, plain.size() - 1));
      break;
    case 2:
      env.csr[hart].sum = env.chance(0.5);
      env.csr[hart].mxr = env.chance(0.3);
      env.csr[hart].adue = env.chance(0.5);
      break;
    case 3:
      current_guest[hart] = static_cast<int>(env.random(0, guests.size() - 1));
      current_vs[hart] = 0;
      [[fallthrough]];
    default: {
      // vsatp to or from Bare needs no fence
      const bool was_bare = current_vs[hart] < 0;
      current_vs[hart] = static_cast<int>(env.random(0, guests[current_guest[hart]].vs.size() - 1));
      if (sv57 && env.chance(0.25)) current_vs[hart] = -1;
      tally.mode_changes += was_bare != (current_vs[hart] < 0);
      env.csr[hart].vsum = env.chance(0.5);
      env.csr[hart].hadue = env.chance(0.5);
    }
  }
  point(hart);
  ++tally.context;
  if (env.options.verbose) env.note(format("hart %d context satp 0x%llx vsatp 0x%llx hgatp 0x%llx", hart,
                                           (unsigned long long)env.csr[hart].satp,
                                           (unsigned long long)env.csr[hart].vsatp,
                                           (unsigned long long)env.csr[hart].hgatp));
}

void RandomRun::toggle_offline() {
  const int hart = static_cast<int>(env.random(0, kNumHarts - 1));
  if (!(world.online_mask >> hart & 1)) return;
  world.set_online(world.online_mask & ~(1u << hart));
  if (env.options.verbose) env.note(format("ONLINE 0x%x", world.online_mask));
  back_online[hart] = env.cycle() + (env.chance(0.3) ? env.random(0, 40) : env.random(100, 3000));
  ++tally.offline;
}

void RandomRun::service_online() {
  uint32_t mask = world.online_mask;
  for (int hart = 0; hart < kNumHarts; ++hart) {
    if (!(mask >> hart & 1) && env.cycle() >= back_online[hart]) mask |= 1u << hart;
  }
  if (mask == world.online_mask) return;
  world.set_online(mask);
  if (env.options.verbose) env.note(format("ONLINE 0x%x", world.online_mask));
}

void RandomRun::write_partition(uint32_t addr, uint32_t value, uint32_t expected) {
  if (env.options.verbose) env.note(format("partition register 0x%x = 0x%08x", addr, value));
  if (env.apb().write(addr, value).error) env.fail(format("partition register 0x%x write refused", addr));
  const ApbResult back = env.apb().read(addr);
  if (back.data != expected) {
    env.fail(format("partition register 0x%x reads 0x%08x after writing 0x%08x, expected 0x%08x", addr, back.data,
                    value, expected));
  }
}

void RandomRun::reprogram_partition() {
  auto mask = [&](int bits) -> uint32_t {
    switch (env.random(0, 3)) {
      case 0: return 0;
      case 1: return uint32_t(1) << env.random(0, bits - 1);
      case 2: return static_cast<uint32_t>(env.random(1, (uint64_t(1) << bits) - 1));
      default: return bits == 32 ? ~0u : (1u << bits) - 1;
    }
  };
  const int index = static_cast<int>(env.random(0, kPartCount - 1));
  const uint32_t base = kRegPartCtrl + kRegPartStride * index;
  switch (env.random(0, 4)) {
    case 0: {
      uint32_t vmid = static_cast<uint32_t>(hyp && env.chance(0.8) ? guests[env.random(0, guests.size() - 1)].vmid
                                                                   : env.random(0, 0x3FFF));
      part_ctrl_[index] = (env.chance(0.7) ? 0x8000'0000u : 0) | vmid;
      write_partition(base, part_ctrl_[index], part_ctrl_[index]);
      break;
    }
    case 1: {
      const uint32_t value = mask(32);
      write_partition(base + (kRegPartVs - kRegPartCtrl), value, value);
      break;
    }
    case 2: {
      const uint32_t value = mask(32);
      write_partition(base + (kRegPartG - kRegPartCtrl), value, hyp ? value : 0);
      break;
    }
    case 3: {
      const uint32_t value = mask(16);
      write_partition(base + (kRegPartNest - kRegPartCtrl), value, hyp ? value : 0);
      break;
    }
    default: {
      // A default mask keeps at least one entry
      const uint32_t which = static_cast<uint32_t>(env.random(0, hyp ? 2 : 0));
      const uint32_t value = std::max<uint32_t>(1, mask(which == 2 ? 16 : 32));
      const uint32_t addr = which == 0 ? kRegPartVsDefault : which == 1 ? kRegPartGDefault : kRegPartNestDefault;
      write_partition(addr, value, value);
    }
  }
  ++tally.partition;
}

// =============================================================================
// ASID and VMID reuse
// =============================================================================

// A guest whose tables a VMID reuse has copied stays unchanged until its
// shootdown completes. Stale walk-cache entries of the old copy can then mix
// only with identical tables, so every answer is the old or the new one.
bool RandomRun::frozen(int guest) const {
  return guest == reused_guest_ && reuse_ring_ >= 0 && !world.shootdowns[reuse_ring_].completed;
}

// New tables under an ASID or VMID in use: every hart that used the old value
// takes the new one, then the shootdown that software owes for the reuse. The
// new tables' writes go to pages that no walk has read, or replace invalid
// PTEs, so they are not told to the model as table changes.
void RandomRun::reuse_tag() {
  if (world.outstanding_shootdowns() >= knobs.max_outstanding) return;
  if (reuse_ring_ >= 0 && !world.shootdowns[reuse_ring_].completed) return;
  model::PtBuilder& builder = world.builder;
  std::vector<int> users;
  Action action;
  const char* what = "satp";
  uint64_t old_value = 0;
  uint64_t new_value = 0;
  reused_guest_ = -1;

  switch (env.random(0, hyp ? 2 : 0)) {
    case 0: {
      const int which = static_cast<int>(env.random(0, plain.size() - 1));
      Space& space = spaces[plain[which]];
      const uint64_t old_satp = builder.satp(space.id, space.asid);
      Space fresh;
      fresh.mode = sv57 && env.chance(0.5) ? other_mode(space.mode) : space.mode;
      fresh.id = builder.new_space(fresh.mode);
      fresh.asid = space.asid;
      tally.mode_changes += fresh.mode != space.mode;
      fill_first_stage(fresh, false);

      // Global pages are the same in every V=0 space
      for (const Leaf& leaf : space.leaves) {
        if (leaf.global) builder.set_pte(fresh.id, leaf.va, leaf.level, builder.read_pte(space.id, leaf.va, leaf.level));
      }
      space = fresh;
      for (int hart = 0; hart < kNumHarts; ++hart) {
        if (current_plain[hart] == which) users.push_back(hart);
      }
      builder.take_journal();
      old_value = old_satp;
      new_value = builder.satp(space.id, space.asid);
      world.model->note_context_reuse(model::Register::Satp, old_value, new_value);
      action = World::asid_action(space.asid);
      break;
    }
    case 1: {
      const int index = static_cast<int>(env.random(0, guests.size() - 1));
      const Guest& guest = guests[index];
      const int which = static_cast<int>(env.random(0, guest.vs.size() - 1));
      Space& space = spaces[guest.vs[which]];
      const uint64_t old_vsatp = builder.satp(space.id, space.asid);
      Space fresh;
      fresh.mode = sv57 && env.chance(0.5) ? other_mode(space.mode) : space.mode;
      fresh.id = builder.new_space(fresh.mode, guest.g_space, next_table_base_);
      next_table_base_ += 0x100'0000;
      tally.mode_changes += fresh.mode != space.mode;
      fresh.asid = space.asid;
      fresh.guest = index;
      fill_first_stage(fresh, true);
      space = fresh;
      for (int hart = 0; hart < kNumHarts; ++hart) {
        if (current_guest[hart] == index && current_vs[hart] == which) users.push_back(hart);
      }
      builder.take_journal();
      old_value = old_vsatp;
      new_value = builder.satp(space.id, space.asid);
      world.model->note_context_reuse(model::Register::Vsatp, old_value, new_value, guest.vmid);
      action = World::asid_action(space.asid, true, guest.vmid);
      what = "vsatp";
      break;
    }
    default: {
      // The guest moves: copies of its tables, and its pages on new frames with the same permissions
      const int index = static_cast<int>(env.random(0, guests.size() - 1));
      Guest& guest = guests[index];
      // Between Sv48x4 and Sv57x4 the 256 TiB guest pages are dropped or added
      const uint64_t old_hgatp = builder.hgatp(guest.g_space, guest.vmid);
      const Mode mode = sv57 && guest.mode != Mode::Sv39x4 && env.chance(0.5) ? other_mode(guest.mode) : guest.mode;
      const int moved = builder.new_space(mode);
      for (int vs : guest.vs) spaces[vs].id = builder.copy_guest_space(spaces[vs].id, moved);
      std::vector<Leaf> kept;
      for (const Leaf& leaf : guest.leaves) {
        if (leaf.level >= static_cast<int>(model::mode_levels(mode))) continue;
        const uint64_t old = builder.read_pte(guest.g_space, leaf.va, leaf.level);
        const uint64_t value = (old & model::PTE_V) ? model::pte_make(fresh_pa(leaf.level), old & 0x3FF) : old;
        builder.set_pte(moved, leaf.va, leaf.level, value);
        kept.push_back(leaf);
      }
      if (mode == Mode::Sv57x4 && guest.mode != Mode::Sv57x4) {
        const Leaf huge{uint64_t(1) << 48, 4, false};
        builder.map(moved, huge.va, fresh_pa(huge.level), huge.level, leaf_flags(true, false));
        kept.push_back(huge);
      }
      tally.mode_changes += mode != guest.mode;
      guest.leaves = kept;
      guest.mode = mode;
      guest.g_space = moved;
      for (int hart = 0; hart < kNumHarts; ++hart) {
        if (current_guest[hart] == index) users.push_back(hart);
      }
      builder.take_journal();
      old_value = old_hgatp;
      new_value = builder.hgatp(guest.g_space, guest.vmid);
      world.model->note_context_reuse(model::Register::Hgatp, old_value, new_value);
      action.kind = static_cast<uint8_t>(SdKind::Vmid);
      action.vmid = guest.vmid;
      reused_guest_ = index;
      what = "hgatp";
    }
  }
  for (int hart = 0; hart < kNumHarts; ++hart) point(hart);

  // From a hart that used the tag, to itself or to every hart
  const int initiator = users.empty() ? static_cast<int>(env.random(0, kNumHarts - 1))
                                      : users[env.random(0, users.size() - 1)];
  const uint32_t targets = env.chance(0.5) ? 1u << initiator : world.all_harts_mask();
  if (env.chance(0.15)) action = everything();
  const RingResult ring = world.ring(initiator, World::local_targets(targets), {action});
  if (!ring.accepted) env.fail(format("doorbell of hart %d refused", initiator));
  reuse_ring_ = ring.index;
  ++tally.reuses;
  ++tally.requests;
  ++tally.actions;
  tally.most_in_flight = std::max(tally.most_in_flight, world.outstanding_shootdowns());
  if (env.options.verbose) {
    env.note(format("request %u follows %s 0x%llx to 0x%llx on %zu harts, from hart %d to 0x%x",
                    unsigned(world.shootdowns[ring.index].seq), what, (unsigned long long)old_value,
                    (unsigned long long)new_value, users.size(), initiator, targets));
  }
}

// =============================================================================
// Reset with requests in flight
// =============================================================================

void RandomRun::reset_in_flight() {
  // A request past its payload read, so targets are inside their windows
  const uint32_t all = world.all_harts_mask();
  const RingResult ring = world.ring(static_cast<int>(env.random(0, kNumHarts - 1)), World::local_targets(all),
                                     {World::asid_action(spaces[plain[0]].asid), everything()});
  if (!ring.accepted) env.fail("doorbell refused before the reset");
  env.run_until([&] { return world.shootdowns[ring.index].payload_read || world.shootdowns[ring.index].completed; },
                5000, "payload read before the reset");
  env.run(env.random(0, 12));
  const int in_flight = world.outstanding_shootdowns();
  env.note(format("reset with %d requests in flight", in_flight));

  env.assert_reset(true);
  world.note_reset();
  env.run(env.random(1, 6));
  stop_traffic();
  for (int hart = 0; hart < kNumHarts; ++hart) back_online[hart] = 0;
  for (uint32_t& value : part_ctrl_) value = 0;
  env.assert_reset(false);

  // A translation and a doorbell in the first cycle after the release
  const uint64_t first = env.cycle() + kResetRelease;
  CorePort& core = env.core(0, kDtlb);
  XlateReq req = draw(0, kDtlb);
  req.virt = false;
  core.push(req);
  const uint64_t answered = core.answered;
  env.step();
  Action action = World::addr_action(spaces[plain[0]].leaves[0].va, 1);
  const RingResult bell = world.ring_bell(0, model::TargetMask{}, {action}, 0);
  if (!bell.accepted) env.fail("doorbell in the first cycle after reset refused");
  const Shootdown& rung = world.shootdowns[bell.index];
  if (rung.doorbell_cycle != first + 3) {
    env.fail(format("doorbell after reset completed at %llu, expected %llu (setup phase at %llu)",
                    (unsigned long long)rung.doorbell_cycle, (unsigned long long)(first + 3),
                    (unsigned long long)first));
  }
  env.run_until([&] { return core.answered > answered; }, 5000, "first request after reset");
  if (core.last_record.accept_cycle != first) {
    env.fail(format("first request after reset accepted at %llu, expected %llu",
                    (unsigned long long)core.last_record.accept_cycle, (unsigned long long)first));
  }
  world.wait_complete(bell.index, 5000);
  start_traffic();
  ++tally.resets;
}

// =============================================================================
// Main loop
// =============================================================================

void RandomRun::run() {
  randomize_axi();
  start_traffic();
  world.sendback_bound = [this] {
    const uint64_t window = kJoinCycles + kSweepHold * uint64_t(knobs.max_outstanding);
    return window + kWalks * kWalkReads * (uint64_t(slowest_read) + kReadHandshake);
  };

  // No answer at all while requests wait is a hang
  uint64_t last_answered = env.total_answered();
  uint64_t last_progress = env.cycle();
  env.monitors.push_back([&] {
    const uint64_t answered = env.total_answered();
    if (answered != last_answered) {
      last_answered = answered;
      last_progress = env.cycle();
    } else if (env.cycle() - last_progress > 10000 && !env.in_reset()) {
      env.fail("no translation answered for 10,000 cycles");
    }
    if (env.cycle() % 256 == 0) check_ages(env);
  });

  const uint64_t end = env.cycle() + knobs.cycles;
  std::vector<uint64_t> reset_at;
  for (int index = 0; index < knobs.resets; ++index) reset_at.push_back(env.cycle() + env.random(knobs.cycles / 5, end - env.cycle() - 2000));
  std::sort(reset_at.begin(), reset_at.end());

  while (env.cycle() < end) {
    env.run(env.random(1, knobs.walker_bound ? 60 : 150));
    service_online();
    if (!reset_at.empty() && env.cycle() >= reset_at.front()) {
      reset_at.erase(reset_at.begin());
      reset_in_flight();
      continue;
    }
    if (knobs.walker_bound && env.chance(0.5)) {
      single_page_shootdown();
      continue;
    }
    const int draw_event = static_cast<int>(env.random(0, 99));
    const unsigned events = knobs.events;
    if (draw_event < 45) {
      if (events & kShootdowns) shootdown();
    } else if (draw_event < 65) {
      if (events & kContexts) switch_context();
    } else if (draw_event < 77) {
      if (events & kOffline) toggle_offline();
    } else if (draw_event < 90) {
      if (events & kPartitions) reprogram_partition();
    } else if (draw_event < 93) {
      if (events & kAxiConfig) randomize_axi();
    } else if (draw_event < 96) {
      if (events & kReuse) reuse_tag();
    }
  }
  env.monitors.clear();
}

// Everything back online, every request complete, then a final sweep and a probe of every leaf
void RandomRun::finish() {
  world.set_online(world.all_harts_mask());
  stop_traffic();
  world.drain(kDrainLimit);
  env.axi().slow.clear();
  world.wait_all_complete(kDrainLimit);

  // Each hart's own pages, mostly cached, before and after a final ALL
  auto probe = [&] {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      for (int index = 0; index < 12; ++index) {
        const Space& space = spaces[plain[current_plain[hart]]];
        XlateReq req;
        req.va = space.leaves[(size_t(hart) * 7 + index) % space.leaves.size()].va + 0x18;
        req.access = kLoad;
        env.core(hart, kDtlb).push(req);
        req.access = kFetch;
        env.core(hart, kItlb).push(req);
        if (!hyp) continue;
        const std::vector<Leaf>& leaves = guest_leaves(hart);
        req.va = leaves[(size_t(hart) * 7 + index) % leaves.size()].va + 0x18;
        req.virt = true;
        req.access = kLoad;
        env.core(hart, kDtlb).push(req);
      }
    }
    world.drain(kDrainLimit);
  };
  probe();
  const RingResult ring = world.ring(0, World::local_targets(world.all_harts_mask()), {everything()});
  world.wait_complete(ring.index);
  probe();

  env.note(format("%llu requests of %llu actions, most %d in flight, %llu payload base moves, %llu offline "
                  "transitions, %llu context switches, %llu ASID or VMID reuses, %llu mode changes, %llu partition "
                  "writes, %llu resets, %llu responses checked",
                  (unsigned long long)tally.requests, (unsigned long long)tally.actions, tally.most_in_flight,
                  (unsigned long long)tally.base_moves, (unsigned long long)tally.offline,
                  (unsigned long long)tally.context, (unsigned long long)tally.reuses,
                  (unsigned long long)tally.mode_changes, (unsigned long long)tally.partition,
                  (unsigned long long)tally.resets, (unsigned long long)world.responses_checked));
  world.sendback_bound = nullptr;
}

void random_run(Env& env, const Knobs& knobs) {
  World& world = World::create(env);
  env.watchdog = env.cycle() + knobs.cycles * 3 + 200000;
  RandomRun run(world, knobs);
  run.build();
  if (run.sv57) watch_sv57_points(world);
  run.run();
  run.finish();
}

}  // namespace

// =============================================================================
// Random mix
// =============================================================================

TB_TEST(random_sd) { random_run(env, Knobs{20000, 6, 0, kShootdowns | kAxiConfig}); }

TB_TEST(random_reconfig) { random_run(env, Knobs{20000, 6, 0, kEveryEvent}); }

// One request in flight at a time, so the other changes meet the shootdown fabric alone
TB_TEST(random_serial) { random_run(env, Knobs{20000, 1, 0, kEveryEvent}); }

TB_TEST(random_reset) { random_run(env, Knobs{15000, 1, 3, kEveryEvent}); }

// Walker-bound misses, most of them two-stage in HYP, and frequent single-page shootdowns
TB_TEST(random_walker_race) { random_run(env, Knobs{20000, 6, 0, kEveryEvent, true}); }

TB_TEST(random_reconfig_long) { random_run(env, Knobs{200000, 10, 2, kEveryEvent}); }

TB_TEST(random_serial_long) { random_run(env, Knobs{200000, 1, 2, kEveryEvent}); }

// =============================================================================
// Two requests of several actions in flight under traffic
// =============================================================================

TB_TEST(sd_multi_action_pair) {
  World& world = World::create(env);
  env.watchdog = env.cycle() + 400000;
  const int space = world.builder.new_space(Mode::Sv39);
  std::vector<uint64_t> pages;
  for (int page = 0; page < 64; ++page) {
    pages.push_back(0x4000'0000 + (uint64_t(page) << 12));
    world.builder.map(space, pages.back(), 0x9000'0000 + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].satp = world.builder.satp(space, 1);
  env.axi().cfg.latency_min = 20;
  env.axi().cfg.latency_max = 120;

  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      env.core(hart, port).source = [&env, &pages, port](XlateReq& req) {
        req.va = pages[env.random(0, pages.size() - 1)] + env.random(0, 511) * 8;
        req.access = port == kItlb ? kFetch : kLoad;
        return true;
      };
    }
  }

  const uint32_t all = world.all_harts_mask();
  uint64_t fresh = 0xA000'0000;
  for (int round = 0; round < 12; ++round) {
    env.run(env.random(50, 400));
    std::vector<Action> first;
    std::vector<Action> second;
    for (int index = 0; index < 4; ++index) {
      const int page = static_cast<int>(env.random(0, pages.size() - 1));
      world.builder.map(space, pages[page], fresh, 0, model::PTE_LEAF_RWX);
      fresh += 0x1000;
      (index % 2 ? second : first).push_back(World::addr_action(pages[page], 1));
      (index % 2 ? first : second).push_back(World::asid_action(1));
    }
    world.commit_tables();
    const RingResult a = world.ring(round % kNumHarts, World::local_targets(all), first);
    const RingResult b = world.ring((round + 1) % kNumHarts, World::local_targets(all), second);
    world.wait_complete(a.index, kMaxAge + 8000);
    world.wait_complete(b.index, kMaxAge + 8000);
  }
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.core(hart, kItlb).source = nullptr;
    env.core(hart, kDtlb).source = nullptr;
  }
  world.drain(kDrainLimit);
}

// =============================================================================
// G-stage purges remove the combined entries of their VMID
// =============================================================================

TB_TEST(sd_gstage_combined) {
  World& world = World::create(env);
  if (env.native()) env.fail("two-stage tests need the HYP build");
  model::PtBuilder& builder = world.builder;
  const uint16_t vmid = 9;
  const int g_space = builder.new_space(Mode::Sv48x4);
  const int vs_space = builder.new_space(Mode::Sv48, g_space, 0x1'0000'0000);
  const uint64_t g_flags = model::PTE_LEAF_RWX | model::PTE_U;

  // 4 KiB guest pages in a 2 MiB G-stage page, a 2 MiB guest page over 4 KiB G-stage pages,
  // and 4 KiB guest pages over 4 KiB G-stage pages
  std::vector<uint64_t> addresses;
  builder.map(g_space, 0x4000'0000, 0x10'0000'0000, 1, g_flags);
  for (int page = 0; page < 8; ++page) {
    builder.map(vs_space, 0x1000 * (page + 1), 0x4000'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX);
    addresses.push_back(0x1000 * (page + 1) + 0x40);
  }
  builder.map(vs_space, 0x20'0000, 0x6000'0000, 1, model::PTE_LEAF_RWX);
  for (int page = 0; page < 16; ++page) {
    builder.map(g_space, 0x6000'0000 + 0x1000 * page, 0x11'0000'0000 + 0x1000 * page, 0, g_flags);
    addresses.push_back(0x20'0000 + 0x1000 * page + 0x80);
  }
  for (int page = 0; page < 4; ++page) {
    builder.map(vs_space, 0x100'0000 + 0x1000 * page, 0x6100'0000 + 0x1000 * page, 0, model::PTE_LEAF_RWX);
    builder.map(g_space, 0x6100'0000 + 0x1000 * page, 0x12'0000'0000 + 0x1000 * page, 0, g_flags);
    addresses.push_back(0x100'0000 + 0x1000 * page + 0xC0);
  }
  builder.take_journal();
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.csr[hart].vsatp = builder.satp(vs_space, 5);
    env.csr[hart].hgatp = builder.hgatp(g_space, vmid);
  }
  const uint32_t all = world.all_harts_mask();

  auto touch = [&] {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      for (uint64_t va : addresses) {
        XlateReq req;
        req.va = va;
        req.virt = true;
        req.access = kLoad;
        env.core(hart, kDtlb).push(req);
        req.access = kFetch;
        env.core(hart, kItlb).push(req);
      }
    }
    world.drain();
  };

  // The entries are cached: a second touch hits in the L1
  touch();
  XlateReq probe;
  probe.va = addresses[0];
  probe.virt = true;
  probe.access = kLoad;
  uint64_t latency = 0;
  world.translate(kNumHarts - 1, kDtlb, probe, &latency);
  if (latency != 2) env.fail(format("combined entry not cached (latency %llu)", (unsigned long long)latency));

  auto gpa_action = [&](uint64_t gpa, unsigned pages, bool every) {
    Action action;
    action.kind = static_cast<uint8_t>(SdKind::Gpa);
    action.vmid = every ? 3 : vmid;
    action.every = every;
    action.pages = static_cast<uint16_t>(pages);
    action.address = gpa;
    return action;
  };
  auto purge = [&](const char* what, const std::vector<Action>& actions) {
    world.commit_tables();
    const RingResult ring = world.ring(1 % kNumHarts, World::local_targets(all), actions);
    if (!ring.accepted) env.fail(format("%s: doorbell refused", what));
    world.wait_complete(ring.index);
    touch();
    env.note(format("%s done", what));
  };

  // The 2 MiB G-stage page moves; one page of it is purged
  builder.map(g_space, 0x4000'0000, 0x20'0000'0000, 1, g_flags);
  purge("GPA inside a 2 MiB G-stage page", {gpa_action(0x4000'3000, 1, false)});

  // A G-stage page under the 2 MiB guest page
  builder.map(g_space, 0x6000'5000, 0x21'0000'0000, 0, g_flags);
  purge("GPA under a 2 MiB guest page", {gpa_action(0x6000'5000, 1, false)});

  // A range of G-stage pages for every VMID
  for (int page = 0; page < 4; ++page) {
    builder.map(g_space, 0x6100'0000 + 0x1000 * page, 0x22'0000'0000 + 0x1000 * page, 0, g_flags);
  }
  purge("GPA of every VMID", {gpa_action(0x60FF'F000, 3, true), gpa_action(0x6100'2000, 2, false)});

  // A G-stage table moves, and every G-stage page with it
  const uint64_t pointer = builder.pte_addr(g_space, 0x6000'0000, 1);
  const uint64_t moved = builder.alloc_pages(1);
  for (int page = 0; page < 16; ++page) {
    world.mem.write64(moved + 8 * page, model::pte_make(0x23'0000'0000 + 0x1000 * page, g_flags));
  }
  builder.write_pte_at(pointer, model::pte_make(moved, model::PTE_V));
  Action vmid_action;
  vmid_action.kind = static_cast<uint8_t>(SdKind::Vmid);
  vmid_action.vmid = vmid;
  purge("VMID after a G-stage table move", {vmid_action});
}

// =============================================================================
// Walk-cache partitions changed while walks run
// =============================================================================

TB_TEST(wc_partition) {
  World& world = World::create(env);
  env.watchdog = env.cycle() + 400000;
  RandomRun run(world, Knobs{});
  run.build();
  env.axi().cfg.latency_min = 10;
  env.axi().cfg.latency_max = 40;
  run.start_traffic();

  // Walks in flight without saturating the walker, which starves misses (see miss_starvation)
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.core(hart, kItlb).rate = 0.8 / kNumHarts;
    env.core(hart, kDtlb).rate = 0.8 / kNumHarts;
  }

  // PTE reads outstanding, by walk slot
  bool reading[8] = {};
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    if (event.id < 8) reading[event.id] = true;
  };
  const auto payload_done = env.axi().on_read_done;
  env.axi().on_read_done = [&](const ReadEvent& event) {
    if (event.id < 8) reading[event.id] = false;
    payload_done(event);
  };
  auto walks_in_flight = [&] { return std::count(reading, reading + 8, true) > 0; };
  const uint32_t all = world.all_harts_mask();
  auto purge = [&](const std::vector<Action>& actions) {
    world.commit_tables();
    const RingResult ring = world.ring(static_cast<int>(env.random(0, kNumHarts - 1)), World::local_targets(all),
                                       actions);
    if (!ring.accepted) env.fail("doorbell refused");
    world.wait_complete(ring.index, kMaxAge + 8000);
  };

  env.monitors.push_back([&env] {
    if (env.cycle() % 256 == 0) check_ages(env);
  });
  env.run(3000);
  for (int round = 0; round < 8; ++round) {
    // Every partition to a VMID of a guest in use, with narrow masks, while walks are in flight
    env.run_until(walks_in_flight, 2000, "a walk in flight");
    for (int index = 0; index < kPartCount; ++index) {
      const uint32_t base = kRegPartCtrl + kRegPartStride * index;
      const uint32_t vmid = run.hyp ? run.guests[(index + round) % run.guests.size()].vmid : 0;
      const uint32_t narrow = 0x3u << (2 * ((index + round) % 8));
      run.write_partition(base, 0x8000'0000u | vmid, 0x8000'0000u | vmid);
      run.write_partition(base + (kRegPartVs - kRegPartCtrl), narrow, narrow);
      run.write_partition(base + (kRegPartG - kRegPartCtrl), narrow << 8, run.hyp ? narrow << 8 : 0);
      run.write_partition(base + (kRegPartNest - kRegPartCtrl), narrow & 0xFFFF, run.hyp ? narrow & 0xFFFF : 0);
    }
    run.write_partition(kRegPartVsDefault, 0xF000'0000u >> (round % 4 * 4), 0xF000'0000u >> (round % 4 * 4));
    env.run(env.random(300, 1200));

    // Entries placed under the old masks must go with a purge of their VMID or ASID
    if (run.hyp) {
      Guest& guest = run.guests[round % run.guests.size()];
      purge({run.change_g(guest, true), run.change_vs(run.spaces[guest.vs[0]])});
    }
    purge({run.change_plain(run.spaces[run.plain[round % run.plain.size()]], true)});
    env.run(env.random(300, 1200));
  }
  env.monitors.clear();
  env.axi().on_read_issue = nullptr;
  env.axi().on_read_done = payload_done;
  run.finish();
}

// =============================================================================
// Misses under sustained traffic with long walks
// =============================================================================

namespace {

// Full-rate traffic over 256 pages with long walks, and ASID requests one at a time
void long_walks(Env& env, int rounds) {
  World& world = World::create(env);
  env.watchdog = env.cycle() + 400000;
  const int space = world.builder.new_space(Mode::Sv48);
  std::vector<uint64_t> pages;
  for (int page = 0; page < 256; ++page) {
    pages.push_back(0x4000'0000 + (uint64_t(page) << 21) + (uint64_t(page % 8) << 12));
    world.builder.map(space, pages.back(), 0x9000'0000 + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  world.builder.take_journal();
  for (int hart = 0; hart < kNumHarts; ++hart) env.csr[hart].satp = world.builder.satp(space, 1);
  env.axi().cfg.latency_min = 60;
  env.axi().cfg.latency_max = 140;

  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      env.core(hart, port).source = [&env, &pages, port](XlateReq& req) {
        req.va = pages[env.random(0, pages.size() - 1)] + env.random(0, 511) * 8;
        req.access = port == kItlb ? kFetch : kLoad;
        return true;
      };
    }
  }

  env.monitors.push_back([&env] {
    if (env.cycle() % 256 == 0) check_ages(env);
  });
  const uint32_t all = world.all_harts_mask();
  if (rounds == 0) env.run(kMaxAge + 8000);
  for (int round = 0; round < rounds; ++round) {
    env.run(env.random(200, 1200));
    const int page = static_cast<int>(env.random(0, pages.size() - 1));
    world.builder.map(space, pages[page], 0xA000'0000 + (uint64_t(round) << 12), 0, model::PTE_LEAF_RWX);
    world.commit_tables();
    const RingResult ring = world.ring(round % kNumHarts, World::local_targets(all), {World::asid_action(1)});
    world.wait_complete(ring.index, kMaxAge + 8000);
  }
  env.monitors.clear();
  for (int hart = 0; hart < kNumHarts; ++hart) {
    env.core(hart, kItlb).source = nullptr;
    env.core(hart, kDtlb).source = nullptr;
  }
  world.drain(kDrainLimit);
}

}  // namespace

TB_TEST(sd_asid_stream) { long_walks(env, 16); }

TB_TEST(miss_starvation) { long_walks(env, 0); }
