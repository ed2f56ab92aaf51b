// =============================================================================
// tests_join.cpp : shared walk caches and walk joins
// =============================================================================

#include <algorithm>
#include <memory>
#include <string>
#include <vector>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;
using model::SdKind;

namespace {

constexpr uint16_t kAsid       = 5;
constexpr uint16_t kOtherAsid  = 6;
constexpr uint16_t kVmid       = 0x21;
constexpr uint64_t kPage       = 0x1000;
constexpr uint64_t kRegion     = 0x4000'0000;
constexpr uint64_t kOldFrames  = 0x9000'0000;
constexpr uint64_t kNewFrames  = 0xA000'0000;
constexpr uint64_t kGuestPages = 0x6000'0000;
constexpr uint64_t kVsTables   = 0x1000'0000;
constexpr uint64_t kOffset     = 0x48;
constexpr int      kWalkerIds  = 8;
constexpr int      kFastRead   = 40;
constexpr int      kSlowRead   = 200;

void need_hyp(Env& env) {
  if (env.native()) env.fail("two-stage cases need the HYP build");
}

void need_harts(Env& env, int harts) {
  if (kNumHarts < harts) env.fail(format("the case needs %d harts", harts));
}

void slow_memory(Env& env) {
  env.axi().cfg.latency_min = kFastRead;
  env.axi().cfg.latency_max = kSlowRead;
}

XlateReq request(uint64_t va, int access = kLoad, bool virt = false) {
  XlateReq req;
  req.va = va + kOffset;
  req.access = access;
  req.virt = virt;
  return req;
}

int port_of(int access) { return access == kFetch ? kItlb : kDtlb; }

const char* kind_name(SdKind kind) {
  switch (kind) {
    case SdKind::Addr: return "ADDR";
    case SdKind::Asid: return "ASID";
    case SdKind::Gpa: return "GPA";
    case SdKind::Vmid: return "VMID";
    case SdKind::All: return "ALL";
  }
  return "?";
}

// =============================================================================
// Monitors
// =============================================================================

// PTE reads of the walk slots, as issued
struct ReadLog {
  std::vector<ReadEvent> reads;

  size_t mark() const { return reads.size(); }
  uint64_t since(size_t from) const { return reads.size() - from; }
  uint64_t at(uint64_t addr, size_t from) const {
    uint64_t count = 0;
    for (size_t index = from; index < reads.size(); ++index) count += reads[index].addr == addr;
    return count;
  }
};

std::shared_ptr<ReadLog> log_reads(Env& env) {
  auto log = std::make_shared<ReadLog>();
  env.axi().on_read_issue = [log](const ReadEvent& event) {
    if (event.id < kWalkerIds) log->reads.push_back(event);
  };
  return log;
}

// Walk requests taken by the walker and walk results, per hart, and the
// walker's purges, each at the cycle of its clock edge
struct WalkLog {
  std::vector<std::vector<uint64_t>> requests = std::vector<std::vector<uint64_t>>(kNumHarts);
  std::vector<std::vector<uint64_t>> results = std::vector<std::vector<uint64_t>>(kNumHarts);
  std::vector<uint64_t> purges;

  size_t count(int hart) const { return requests[hart].size(); }
  uint64_t first_after(int hart, uint64_t cycle) const {
    for (uint64_t seen : requests[hart]) {
      if (seen >= cycle) return seen;
    }
    return 0;
  }
  uint64_t purge_after(uint64_t cycle) const {
    for (uint64_t seen : purges) {
      if (seen >= cycle) return seen;
    }
    return 0;
  }
};

std::shared_ptr<WalkLog> log_walks(Env& env) {
  auto log = std::make_shared<WalkLog>();
  auto valid = std::make_shared<Signal>("walk_valid");
  auto ready = std::make_shared<Signal>("walk_ready");
  auto result = std::make_shared<Signal>("walk_rsp_valid");
  auto purge = std::make_shared<Signal>("u_walker.purge_fire");
  env.monitors.push_back([&env, log, valid, ready, result, purge] {
    env.dut().eval();
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (valid->bit(hart) && ready->bit(hart)) log->requests[hart].push_back(env.cycle());
      if (result->bit(hart)) log->results[hart].push_back(env.cycle());
    }
    if (purge->bit(0)) log->purges.push_back(env.cycle());
  });
  return log;
}

// Requests pushed at a given cycle, from a monitor
struct PushPlan {
  struct Entry {
    uint64_t cycle = 0;
    int      hart = 0;
    XlateReq req;
  };
  std::vector<Entry> entries;
};

std::shared_ptr<PushPlan> plan_pushes(Env& env) {
  auto plan = std::make_shared<PushPlan>();
  env.monitors.push_back([&env, plan] {
    auto& entries = plan->entries;
    for (auto entry = entries.begin(); entry != entries.end();) {
      if (entry->cycle <= env.cycle()) {
        env.core(entry->hart, port_of(entry->req.access)).push(entry->req);
        entry = entries.erase(entry);
      } else {
        ++entry;
      }
    }
  });
  return plan;
}

// Answer cycle and answer of each hart's last response
struct Answers {
  std::vector<uint64_t> cycle = std::vector<uint64_t>(kNumHarts, 0);
  std::vector<XlateRsp> rsp = std::vector<XlateRsp>(kNumHarts);
  std::vector<uint64_t> accepted = std::vector<uint64_t>(kNumHarts, 0);
};

std::shared_ptr<Answers> log_answers(Env& env) {
  auto answers = std::make_shared<Answers>();
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      env.core(hart, port).on_response = [answers, hart](const Accepted& record, const XlateRsp& rsp,
                                                         uint64_t cycle) {
        answers->cycle[hart] = cycle;
        answers->rsp[hart] = rsp;
        answers->accepted[hart] = record.accept_cycle;
      };
    }
  }
  return answers;
}

// =============================================================================
// Answers against the scoreboard
// =============================================================================

struct Tally {
  int answers = 0;
  int wrong = 0;
  std::string first;
};

// Every answer goes through the scoreboard, and its failures are counted
// rather than ending the run
std::shared_ptr<Tally> tally_answers(World& world) {
  auto tally = std::make_shared<Tally>();
  world.env.check = [&world, tally](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
    ++tally->answers;
    const std::string error = world.check(record, rsp, cycle);
    if (error.empty()) return std::string();
    ++tally->wrong;
    if (tally->first.empty()) {
      tally->first = format("hart %d va 0x%llx access %d accepted in cycle %llu, answered in cycle %llu: %s",
                            record.hart, (unsigned long long)record.req.va, record.req.access,
                            (unsigned long long)record.accept_cycle, (unsigned long long)cycle, error.c_str());
    }
    return std::string();
  };
  return tally;
}

void expect_right(Env& env, const Tally& tally) {
  env.note(format("%d answers, %d wrong", tally.answers, tally.wrong));
  if (tally.wrong > 0) {
    env.fail_later(format("%d of %d answers wrong, first on %s", tally.wrong, tally.answers, tally.first.c_str()));
  }
}

// =============================================================================
// Page tables
// =============================================================================

// One tree: a satp tree, or a VS tree over a G-stage tree of its own, with
// pages at kRegion on frames from the given base
struct Tree {
  int      space = -1;
  int      g_space = -1;
  HartCsr  csr;
  bool     guest = false;

  uint64_t va(int page) const { return kRegion + kPage * page; }
  uint64_t leaf(World& world, int page) const { return world.builder.pte_addr(space, va(page), 0); }
};

Tree build_tree(World& world, bool guest, int pages, uint64_t frames, uint16_t asid, uint16_t vmid,
                uint64_t flags = model::PTE_LEAF_RWX) {
  model::PtBuilder& builder = world.builder;
  Tree tree;
  tree.guest = guest;
  if (!guest) {
    tree.space = builder.new_space(Mode::Sv39);
    for (int page = 0; page < pages; ++page) builder.map(tree.space, tree.va(page), frames + kPage * page, 0, flags);
    tree.csr.satp = builder.satp(tree.space, asid);
  } else {
    tree.g_space = builder.new_space(Mode::Sv39x4);
    tree.space = builder.new_space(Mode::Sv39, tree.g_space, kVsTables);
    for (int page = 0; page < pages; ++page) {
      builder.map(tree.space, tree.va(page), kGuestPages + kPage * page, 0, flags);
      builder.map(tree.g_space, kGuestPages + kPage * page, frames + kPage * page, 0,
                  model::PTE_LEAF_RWX | model::PTE_U);
    }
    tree.csr.vsatp = builder.satp(tree.space, asid);
    tree.csr.hgatp = builder.hgatp(tree.g_space, vmid);
  }
  builder.take_journal();
  return tree;
}

// Context inputs of a tree, keeping the hart's status bits
void use_tree(Env& env, int hart, const Tree& tree) {
  env.csr[hart].satp = tree.csr.satp;
  env.csr[hart].vsatp = tree.csr.vsatp;
  env.csr[hart].hgatp = tree.csr.hgatp;
}

}  // namespace

// =============================================================================
// Shared entries: one tree on several harts
// =============================================================================

namespace {

enum class Share { kSame, kGlobal, kGuest };

// Hart 0 walks page 0 cold, then other harts walk its neighbours one at a
// time. With the tree's non-leaf entries in the walk caches, each of those
// walks reads the leaf alone (V=0), or the VS leaf and the G-stage leaf.
void share_case(Env& env, Share kind) {
  World& world = World::create(env);
  const bool guest = kind == Share::kGuest;
  if (guest) need_hyp(env);
  need_harts(env, 2);
  constexpr int kPages = 8;
  Tree tree = build_tree(world, guest, kPages, kOldFrames, kAsid, kVmid);

  // Global tree: G in every PTE from the root down, another ASID on the other harts
  if (kind == Share::kGlobal) {
    for (int page = 0; page < kPages; ++page) {
      for (int level = 2; level >= 0; --level) {
        const uint64_t value = world.builder.read_pte(tree.space, tree.va(page), level);
        world.builder.set_pte(tree.space, tree.va(page), level, value | model::PTE_G);
      }
    }
    world.builder.take_journal();
  }
  for (int hart = 0; hart < kNumHarts; ++hart) {
    use_tree(env, hart, tree);
    if (kind == Share::kGlobal && hart != 0) env.csr[hart].satp = world.builder.satp(tree.space, kOtherAsid);
  }
  slow_memory(env);
  const std::shared_ptr<Tally> tally = tally_answers(world);
  const std::shared_ptr<ReadLog> reads = log_reads(env);
  env.run(kContextDelay + 2);

  size_t mark = reads->mark();
  world.translate(0, kDtlb, request(tree.va(0), kLoad, guest));
  const uint64_t cold = reads->since(mark);
  const uint64_t warm = guest ? 2 : 1;
  std::string seen = format("hart 0 page 0 %llu", (unsigned long long)cold);
  int mismatches = 0;
  if (!guest && cold != 3) ++mismatches;

  for (int page = 1; page < kPages; ++page) {
    const int hart = 1 + (page - 1) % (kNumHarts - 1);
    mark = reads->mark();
    world.translate(hart, kDtlb, request(tree.va(page), kLoad, guest));
    const uint64_t count = reads->since(mark);
    seen += format(", hart %d page %d %llu", hart, page, (unsigned long long)count);
    mismatches += count != warm;
  }
  env.note("PTE reads per walk: " + seen);
  expect_right(env, *tally);
  if (mismatches > 0) {
    env.fail(format("%d walks off the expected count (%s on each other hart): %s", mismatches,
                    guest ? "2 reads" : "3 reads cold, then 1", seen.c_str()));
  }
}

}  // namespace

TB_TEST(join_share_sv39) { share_case(env, Share::kSame); }
TB_TEST(join_share_global) { share_case(env, Share::kGlobal); }
TB_TEST(join_share_guest) { share_case(env, Share::kGuest); }

// =============================================================================
// Join: every hart misses on one cold page
// =============================================================================

namespace {

// Each round builds two fresh trees of one shape under new tags. Hart 0
// alone walks the first, which gives the reads of one walk, cold and then
// for a neighbour page. Then every hart misses on the same pages of the
// second within a few cycles, and the walker must read the same PTEs once.
void every_hart_case(Env& env, bool guest) {
  World& world = World::create(env);
  if (guest) need_hyp(env);
  slow_memory(env);
  env.watchdog = env.cycle() + 400000;
  const std::shared_ptr<Tally> tally = tally_answers(world);
  const std::shared_ptr<ReadLog> reads = log_reads(env);
  const std::shared_ptr<WalkLog> walks = log_walks(env);

  struct Round {
    int spread;
    int access;
  };
  const std::vector<Round> rounds = {{0, kLoad}, {1, kLoad}, {3, kLoad}, {6, kLoad}, {0, kFetch}, {10, kLoad}};
  std::string seen;
  int mismatches = 0;
  int missing = 0;
  for (size_t round = 0; round < rounds.size(); ++round) {
    const uint16_t tag = static_cast<uint16_t>(0x40 + 2 * round);
    const uint64_t frames = kOldFrames + 0x100'0000 * round;
    const Tree single = build_tree(world, guest, 2, frames, guest ? kAsid : tag, tag);
    const Tree shared = build_tree(world, guest, 2, frames + 0x80'0000, guest ? kAsid : tag + 1, tag + 1);
    const int access = rounds[round].access;
    const int port = port_of(access);

    // Reads of one walk
    use_tree(env, 0, single);
    env.run(kContextDelay + 2);
    uint64_t one_walk[2];
    for (int page = 0; page < 2; ++page) {
      const size_t mark = reads->mark();
      world.translate(0, port, request(single.va(page), access, guest));
      one_walk[page] = reads->since(mark);
    }
    if (!guest && (one_walk[0] != 3 || one_walk[1] != 1)) {
      env.fail(format("round %zu: hart 0 alone reads %llu and %llu PTEs, expected 3 and 1", round,
                      (unsigned long long)one_walk[0], (unsigned long long)one_walk[1]));
    }

    // Every hart on the shared tree, each within the round's spread
    for (int hart = 0; hart < kNumHarts; ++hart) use_tree(env, hart, shared);
    env.run(kContextDelay + 2);
    for (int page = 0; page < 2; ++page) {
      const int spread = rounds[round].spread;
      std::vector<int> delay(kNumHarts);
      for (int hart = 0; hart < kNumHarts; ++hart) delay[hart] = static_cast<int>(env.random(0, spread));
      std::vector<size_t> before(kNumHarts);
      for (int hart = 0; hart < kNumHarts; ++hart) before[hart] = walks->count(hart);
      const size_t mark = reads->mark();
      for (int cycle = 0; cycle <= spread; ++cycle) {
        for (int hart = 0; hart < kNumHarts; ++hart) {
          if (delay[hart] == cycle) env.core(hart, port).push(request(shared.va(page), access, guest));
        }
        env.run(1);
      }
      world.drain();
      const uint64_t count = reads->since(mark);
      int asked = 0;
      for (int hart = 0; hart < kNumHarts; ++hart) asked += walks->count(hart) > before[hart];
      seen += format("%s%llu/%llu", seen.empty() ? "" : " ", (unsigned long long)count,
                     (unsigned long long)one_walk[page]);
      mismatches += count != one_walk[page];
      missing += asked != kNumHarts;
    }
  }
  env.note("PTE reads of every hart, against one walk, per step: " + seen);
  expect_right(env, *tally);
  if (missing > 0) env.fail_later(format("%d steps in which not every hart asked the walker", missing));
  if (mismatches > 0) {
    env.fail(format("%d of %zu steps read other than the PTEs of one walk (seen/one walk: %s)", mismatches,
                    2 * rounds.size(), seen.c_str()));
  }
}

}  // namespace

TB_TEST(join_every_hart) { every_hart_case(env, false); }
TB_TEST(join_every_hart_guest) { every_hart_case(env, true); }

// =============================================================================
// No join across request differences
// =============================================================================

namespace {

enum class Apart {
  kStoreDirty,   // store and load, D clear, ADUE set: the store sets D
  kStoreFault,   // store and load, D clear, ADUE clear: the store faults
  kPrivilege,    // U and S loads of a U page, SUM clear: the S load faults
  kMxr,          // loads of an execute-only page with and without MXR
  kAsid,         // loads under two ASIDs of one tree
  kHlvx          // HLVX and plain guest loads of an execute-only VS page
};

// Hart 0 sends the first request kind and hart 1 the second, on a fresh page
// of one leaf table, in the same cycle or a few cycles apart in either
// order. Each is walked on its own, so the leaf is read twice.
void apart_case(Env& env, Apart kind) {
  World& world = World::create(env);
  const bool guest = kind == Apart::kHlvx;
  if (guest) need_hyp(env);
  need_harts(env, 2);
  constexpr int kRounds = 12;
  const int kSkews[kRounds] = {0, 0, 1, 1, 3, 3, 6, 6, 0, 0, 2, 2};

  uint64_t flags = model::PTE_LEAF_RWX;
  switch (kind) {
    case Apart::kStoreDirty:
    case Apart::kStoreFault: flags = model::PTE_V | model::PTE_R | model::PTE_W | model::PTE_A; break;
    case Apart::kPrivilege: flags = model::PTE_LEAF_RW | model::PTE_U; break;
    case Apart::kMxr:
    case Apart::kHlvx: flags = model::PTE_V | model::PTE_X | model::PTE_A | model::PTE_D; break;
    case Apart::kAsid: break;
  }

  // Page 0 is the warm-up page, readable by every request kind
  Tree tree = build_tree(world, guest, kRounds + 1, kOldFrames, kAsid, kVmid, flags);
  world.builder.map(tree.space, tree.va(0), guest ? kGuestPages : kOldFrames, 0,
                    model::PTE_LEAF_RWX | (kind == Apart::kPrivilege ? model::PTE_U : 0));
  world.builder.take_journal();
  for (int hart = 0; hart < 2; ++hart) {
    use_tree(env, hart, tree);
    env.csr[hart].adue = kind == Apart::kStoreDirty;
    env.csr[hart].hadue = kind == Apart::kStoreDirty;
  }
  if (kind == Apart::kMxr) env.csr[0].mxr = true;
  if (kind == Apart::kAsid) env.csr[1].satp = world.builder.satp(tree.space, kOtherAsid);
  slow_memory(env);
  const std::shared_ptr<Tally> tally = tally_answers(world);
  const std::shared_ptr<ReadLog> reads = log_reads(env);
  const std::shared_ptr<WalkLog> walks = log_walks(env);
  int faults = 0;
  for (int hart = 0; hart < 2; ++hart) {
    env.core(hart, kDtlb).on_response = [&faults](const Accepted&, const XlateRsp& rsp, uint64_t) {
      faults += rsp.fault;
    };
  }
  env.run(kContextDelay + 2);

  auto first = [&](int page) {
    XlateReq req = request(tree.va(page), kLoad, guest);
    if (kind == Apart::kStoreDirty || kind == Apart::kStoreFault) req.access = kStore;
    if (kind == Apart::kPrivilege) req.priv_u = true;
    if (kind == Apart::kHlvx) req.hlvx = true;
    return req;
  };
  auto second = [&](int page) { return request(tree.va(page), kLoad, guest); };

  // Warm walk caches on both harts
  XlateReq warm = second(0);
  warm.priv_u = kind == Apart::kPrivilege;
  world.translate(0, kDtlb, warm);
  world.translate(1, kDtlb, warm);

  std::string seen;
  int mismatches = 0;
  int clean = 0;
  int apart = 0;
  const int faults_before = faults;
  const uint64_t atomics_before = env.axi().atomics_total;
  for (int round = 0; round < kRounds; ++round) {
    const int page = round + 1;
    const int skew = kSkews[round];
    const bool first_leads = round % 2 == 0;
    const uint64_t leaf = tree.leaf(world, page);
    const size_t mark = reads->mark();
    const size_t results = walks->results[0].size() + walks->results[1].size();
    const uint64_t start = env.cycle();
    env.core(first_leads ? 0 : 1, kDtlb).push(first_leads ? first(page) : second(page));
    env.run(skew);
    env.core(first_leads ? 1 : 0, kDtlb).push(first_leads ? second(page) : first(page));
    world.drain();

    // Both walk requests taken before the first result
    const uint64_t last_request = std::max(walks->first_after(0, start), walks->first_after(1, start));
    uint64_t first_result = ~uint64_t{0};
    for (int hart = 0; hart < 2; ++hart) {
      for (uint64_t cycle : walks->results[hart]) {
        if (cycle >= start) first_result = std::min(first_result, cycle);
      }
    }
    apart += walks->results[0].size() + walks->results[1].size() == results || last_request == 0 ||
             last_request >= first_result;
    const uint64_t count = reads->at(leaf, mark);
    mismatches += count != 2;
    seen += format("%s%llu", round == 0 ? "" : " ", (unsigned long long)count);
    if (kind == Apart::kStoreDirty && !(world.mem.read64(leaf) & model::PTE_D)) ++clean;
  }
  const bool faulting = kind != Apart::kStoreDirty && kind != Apart::kAsid;
  env.note(format("leaf reads per round: %s; %d faults", seen.c_str(), faults - faults_before));
  expect_right(env, *tally);
  if (apart > 0) env.fail_later(format("in %d of %d rounds the two walks were not out together", apart, kRounds));
  if (faulting && faults - faults_before != kRounds) {
    env.fail_later(format("%d faults in %d rounds, expected one a round", faults - faults_before, kRounds));
  }
  if (kind == Apart::kStoreDirty) {
    const uint64_t atomics = env.axi().atomics_total - atomics_before;
    env.note(format("%llu AtomicCompares", (unsigned long long)atomics));
    if (clean > 0) env.fail_later(format("%d of %d stored pages left with D clear in memory", clean, kRounds));
    if (atomics != kRounds) {
      env.fail_later(format("%llu AtomicCompares for %d store walks", (unsigned long long)atomics, kRounds));
    }
  }
  if (mismatches > 0) {
    env.fail(format("%d of %d rounds read the leaf other than twice: %s", mismatches, kRounds, seen.c_str()));
  }
}

}  // namespace

TB_TEST(join_apart_store_dirty) { apart_case(env, Apart::kStoreDirty); }
TB_TEST(join_apart_store_fault) { apart_case(env, Apart::kStoreFault); }
TB_TEST(join_apart_privilege) { apart_case(env, Apart::kPrivilege); }
TB_TEST(join_apart_mxr) { apart_case(env, Apart::kMxr); }
TB_TEST(join_apart_asid) { apart_case(env, Apart::kAsid); }
TB_TEST(join_apart_hlvx) { apart_case(env, Apart::kHlvx); }

// =============================================================================
// Join and shootdowns
// =============================================================================

namespace {

// Leaf reads held this long, so that a shootdown with an L2 sweep completes
// while the walk that read the old leaf is still out
constexpr int kHold = 1200;

Action sd_action(SdKind kind, uint64_t va) {
  if (kind == SdKind::Addr) return World::addr_action(va, 1);
  if (kind == SdKind::Asid) return World::asid_action(kAsid);
  Action action;
  action.kind = static_cast<uint8_t>(SdKind::All);
  return action;
}

struct JoinSetup {
  World&  world;
  Tree    tree;
  std::shared_ptr<Tally>   tally;
  std::shared_ptr<ReadLog> reads;
  std::shared_ptr<WalkLog> walks;
  std::shared_ptr<Answers> answers;

  JoinSetup(World& target, int pages)
      : world(target), tree(build_tree(target, false, pages, kOldFrames, kAsid, kVmid)) {
    Env& env = world.env;
    need_harts(env, 2);
    for (int hart = 0; hart < kNumHarts; ++hart) use_tree(env, hart, tree);
    slow_memory(env);
    env.axi().capture_at_issue = true;
    tally = tally_answers(world);
    reads = log_reads(env);
    walks = log_walks(env);
    answers = log_answers(env);
    env.run(kContextDelay + 2);
  }

  uint64_t old_pa(int page) const { return kOldFrames + kPage * page + kOffset; }
  uint64_t new_pa(int page) const { return kNewFrames + kPage * page + kOffset; }

  // Every read of the page's leaf is held, and the payload read takes a fixed
  // time so that the walker's purge comes at a known cycle
  void hold(int page) {
    const uint64_t leaf = tree.leaf(world, page);
    world.env.axi().slow.assign({SlowRange{leaf, leaf + 8, kHold},
                                 SlowRange{kPayloadArea, kPayloadArea + 0x10'0000, kFastRead}});
  }
  void release() { world.env.axi().slow.clear(); }

  // Hart 0 walks the page with its leaf read held, old value taken at issue
  void start_walk(int page) {
    Env& env = world.env;
    const uint64_t leaf = tree.leaf(world, page);
    hold(page);
    const size_t mark = reads->mark();
    env.core(0, kDtlb).push(request(tree.va(page)));
    env.run_until([&] { return reads->at(leaf, mark) > 0; }, 4000, "the held leaf read of hart 0");
  }

  // Hart 1 asks for the same page and is taken by the walker
  void join(int page) {
    Env& env = world.env;
    const size_t before = walks->count(1);
    env.core(1, kDtlb).push(request(tree.va(page)));
    env.run_until([&] { return walks->count(1) > before; }, 4000, "the walk request of hart 1");
  }

  void remap(int page) {
    world.builder.map(tree.space, tree.va(page), kNewFrames + kPage * page, 0, model::PTE_LEAF_RWX);
    world.commit_tables();
  }
};

// Hart 1 joins hart 0's walk of a page, the page is moved while the walk is
// out, and a shootdown of the given kind targets one of the two. The
// target's answer, given after the completion, must be the new frame.
void sd_case(Env& env, SdKind kind, int target) {
  World& world = World::create(env);
  constexpr int kRounds = 6;
  JoinSetup setup(world, kRounds + 1);
  env.watchdog = env.cycle() + 100000;

  // Warm walk caches on both harts
  world.translate(0, kDtlb, request(setup.tree.va(0)));
  world.translate(1, kDtlb, request(setup.tree.va(0)));

  const int join_delay[kRounds] = {0, 2, 10, 40, 0, 120};
  const int ring_delay[kRounds] = {0, 20, 100, 5, 250, 0};
  std::string seen;
  for (int round = 0; round < kRounds; ++round) {
    const int page = round + 1;
    const uint64_t leaf = setup.tree.leaf(world, page);
    const size_t mark = setup.reads->mark();
    setup.start_walk(page);
    env.run(join_delay[round]);
    setup.join(page);
    env.run(ring_delay[round]);
    setup.remap(page);
    const Action action = sd_action(kind, setup.tree.va(page));
    const RingResult ring = world.ring(target, World::local_targets(1u << target), {action});
    if (!ring.accepted) env.fail(format("round %d: doorbell refused", round));
    world.wait_complete(ring.index);
    const uint64_t completed = world.shootdowns[ring.index].completion_cycle;
    world.drain(10000);
    setup.release();

    const XlateRsp& rsp = setup.answers->rsp[target];
    const uint64_t answered = setup.answers->cycle[target];
    const XlateRsp& other = setup.answers->rsp[target ^ 1];
    seen += format("%sround %d: hart %d 0x%llx at %+lld, hart %d %s, %llu leaf reads", round == 0 ? "" : "; ",
                   round, target, (unsigned long long)rsp.pa, (long long)(answered - completed), target ^ 1,
                   other.fault ? "fault" : other.pa == setup.old_pa(page) ? "old" : "new",
                   (unsigned long long)setup.reads->at(leaf, mark));
    if (answered <= completed) {
      env.fail(format("round %d: hart %d answered in cycle %llu, before the completion in cycle %llu", round, target,
                      (unsigned long long)answered, (unsigned long long)completed));
    }
    if (rsp.fault || rsp.pa != setup.new_pa(page)) {
      env.fail_later(format("round %d: hart %d gives %s0x%llx after the completion, expected 0x%llx", round, target,
                            rsp.fault ? "fault " : "", (unsigned long long)rsp.pa,
                            (unsigned long long)setup.new_pa(page)));
    }

    // Both harts again, against the scoreboard
    world.translate(0, kDtlb, request(setup.tree.va(page)));
    world.translate(1, kDtlb, request(setup.tree.va(page)));
  }
  env.note(seen);
  expect_right(env, *setup.tally);
}

// A shootdown to hart 1 lands while hart 0's walk of the moved page is out,
// just before hart 1's miss of that page reaches the walker. Hart 1 must walk
// the new tables. A first request of each kind gives the cycle of the
// walker's purge after the doorbell, and hart 1's request is then pushed
// from 16 cycles before that purge to 40 after it.
void before_walk_case(Env& env) {
  World& world = World::create(env);
  const std::vector<SdKind> kinds = {SdKind::Addr, SdKind::Asid, SdKind::All};
  const std::vector<int> offsets = {-16, -8, -4, -2, 0, 1, 2, 3, 4, 6, 8, 12, 16, 24, 40};
  const int rounds = static_cast<int>(kinds.size() * offsets.size());
  JoinSetup setup(world, rounds + 1);
  env.watchdog = env.cycle() + 400000;
  const std::shared_ptr<PushPlan> plan = plan_pushes(env);
  world.translate(0, kDtlb, request(setup.tree.va(0)));
  world.translate(1, kDtlb, request(setup.tree.va(0)));

  std::string seen;
  int page = 1;
  for (SdKind kind : kinds) {
    // Purge cycle after the start of the doorbell's register writes
    setup.hold(0);
    uint64_t start = env.cycle();
    RingResult ring = world.ring(1, World::local_targets(1u << 1), {sd_action(kind, setup.tree.va(0))});
    if (!ring.accepted) env.fail(format("%s: doorbell refused", kind_name(kind)));
    world.wait_complete(ring.index);
    const uint64_t purge_offset = setup.walks->purge_after(start) - start;
    if (setup.walks->purge_after(start) == 0) env.fail(format("%s: no purge of the walker seen", kind_name(kind)));
    setup.release();

    long smallest = -1;
    for (int offset : offsets) {
      const std::string where = format("%s at %+d", kind_name(kind), offset);
      setup.start_walk(page);
      setup.remap(page);
      start = env.cycle();
      plan->entries.push_back({start + purge_offset + offset, 1, request(setup.tree.va(page))});
      const size_t asked = setup.walks->count(1);
      ring = world.ring(1, World::local_targets(1u << 1), {sd_action(kind, setup.tree.va(page))});
      if (!ring.accepted) env.fail(where + ": doorbell refused");
      world.wait_complete(ring.index);
      const uint64_t completed = world.shootdowns[ring.index].completion_cycle;
      world.drain(10000);
      setup.release();

      // The first walk request of hart 1 after the walker's purge
      const uint64_t purge = setup.walks->purge_after(start);
      uint64_t walk = 0;
      for (size_t index = asked; index < setup.walks->requests[1].size() && walk == 0; ++index) {
        if (setup.walks->requests[1][index] > purge) walk = setup.walks->requests[1][index];
      }
      const long gap = walk != 0 && purge != 0 ? static_cast<long>(walk - purge) : -1;
      if (gap >= 0 && (smallest < 0 || gap < smallest)) smallest = gap;
      const XlateRsp& rsp = setup.answers->rsp[1];
      const uint64_t answered = setup.answers->cycle[1];
      if (answered <= completed) {
        env.fail(format("%s: hart 1 answered in cycle %llu, before the completion in cycle %llu", where.c_str(),
                        (unsigned long long)answered, (unsigned long long)completed));
      }
      if (rsp.fault || rsp.pa != setup.new_pa(page)) {
        env.fail_later(format("%s: hart 1 gives %s0x%llx after the completion, expected 0x%llx", where.c_str(),
                              rsp.fault ? "fault " : "", (unsigned long long)rsp.pa,
                              (unsigned long long)setup.new_pa(page)));
      }
      seen += format("%s%s: accepted %+lld, walk %+ld after the purge", seen.empty() ? "" : "; ", where.c_str(),
                     (long long)(setup.answers->accepted[1] - purge), gap);
      ++page;
    }
    env.note(format("%s: purge %llu cycles after the doorbell writes begin, hart 1's walk request at least %ld "
                    "cycles after it",
                    kind_name(kind), (unsigned long long)purge_offset, smallest));
  }
  env.note(seen);
  expect_right(env, *setup.tally);
}

}  // namespace

TB_TEST(join_sd_addr_joiner) { sd_case(env, SdKind::Addr, 1); }
TB_TEST(join_sd_asid_joiner) { sd_case(env, SdKind::Asid, 1); }
TB_TEST(join_sd_all_joiner) { sd_case(env, SdKind::All, 1); }
TB_TEST(join_sd_addr_owner) { sd_case(env, SdKind::Addr, 0); }
TB_TEST(join_sd_asid_owner) { sd_case(env, SdKind::Asid, 0); }
TB_TEST(join_sd_all_owner) { sd_case(env, SdKind::All, 0); }
TB_TEST(join_sd_before_walk) { before_walk_case(env); }

// =============================================================================
// Join and context change
// =============================================================================

namespace {

// Hart 1 joins hart 0's walk of a page, then one of the two moves to a new
// ASID over a tree of its own while the walk is out. Both requests are of
// the earlier context and are answered with its translation, and the hart
// that moved then gets the new tree's frame for the same page.
void context_case(Env& env, int mover) {
  World& world = World::create(env);
  constexpr int kRounds = 8;
  constexpr uint16_t kNewAsid = 7;
  JoinSetup setup(world, kRounds + 1);
  const Tree other = build_tree(world, false, kRounds + 1, kNewFrames, kNewAsid, kVmid);
  env.watchdog = env.cycle() + 100000;
  world.translate(0, kDtlb, request(setup.tree.va(0)));
  world.translate(1, kDtlb, request(setup.tree.va(0)));

  const int change_delay[kRounds] = {0, 1, 2, 3, 5, 12, 60, 300};
  std::string seen;
  for (int round = 0; round < kRounds; ++round) {
    const int page = round + 1;
    setup.start_walk(page);
    setup.join(page);
    env.run(change_delay[round]);
    use_tree(env, mover, other);
    world.drain(10000);
    setup.release();
    for (int hart = 0; hart < 2; ++hart) {
      const XlateRsp& rsp = setup.answers->rsp[hart];
      if (rsp.fault || rsp.pa != setup.old_pa(page)) {
        env.fail_later(format("round %d: hart %d gives %s0x%llx for its earlier context, expected 0x%llx", round,
                              hart, rsp.fault ? "fault " : "", (unsigned long long)rsp.pa,
                              (unsigned long long)setup.old_pa(page)));
      }
    }

    // The new context, then back to the first
    const XlateRsp moved = world.translate(mover, kDtlb, request(other.va(page)));
    seen += format("%s%s", round == 0 ? "" : " ", !moved.fault && moved.pa == setup.new_pa(page) ? "new" : "other");
    use_tree(env, mover, setup.tree);
    env.run(kContextDelay + 2);
    world.translate(mover, kDtlb, request(setup.tree.va(page)));
  }
  env.note("hart " + std::to_string(mover) + " in the new context: " + seen);
  expect_right(env, *setup.tally);
}

}  // namespace

TB_TEST(join_context_joiner) { context_case(env, 1); }
TB_TEST(join_context_owner) { context_case(env, 0); }
