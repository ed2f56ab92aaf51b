// =============================================================================
// tests_context.cpp : guest tag width and earlier-context fills
// =============================================================================

#include <memory>
#include <utility>
#include <vector>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Action;
using model::Mode;
using model::SdKind;

namespace {

constexpr uint16_t kAsid        = 5;
constexpr uint16_t kVmid        = 3;
constexpr uint64_t kOldFrames   = 0x9000'0000;
constexpr uint64_t kNewFrames   = 0xA000'0000;
constexpr uint64_t kOldGuest    = 0x4000'0000;
constexpr uint64_t kNewGuest    = 0x5000'0000;
constexpr uint64_t kRegion      = 0x12'3440'0000;
constexpr int      kSlowLatency = 200;

void need_hyp(Env& env) {
  if (env.native()) env.fail("two-stage tests need the HYP build");
}

// Walk requests of one hart that the walker took, from the slice handshake
std::shared_ptr<uint64_t> count_walks(Env& env, int hart) {
  auto count = std::make_shared<uint64_t>(0);
  auto valid = std::make_shared<Signal>("walk_valid");
  auto ready = std::make_shared<Signal>("walk_ready");
  env.monitors.push_back([&env, hart, count, valid, ready] {
    env.dut().eval();
    if (valid->bit(hart) && ready->bit(hart)) ++*count;
  });
  return count;
}

// Event counters of one hart, read as deltas from a baseline
struct Counters {
  World& world;
  std::vector<uint32_t> events;
  std::vector<uint64_t> base;

  Counters(World& target, int hart, std::vector<uint32_t> selected) : world(target), events(std::move(selected)) {
    for (size_t index = 0; index < events.size(); ++index) {
      world.select_counter(static_cast<int>(index), cnt_select(events[index], hart));
    }
    mark();
  }

  void mark() {
    world.env.run(kCounterLatency + 2);
    base.clear();
    for (size_t index = 0; index < events.size(); ++index) base.push_back(world.read_counter(static_cast<int>(index)));
  }

  // Every counter moved by exactly its expected count since the last mark
  void expect(const char* step, const std::vector<uint64_t>& deltas) {
    world.env.run(kCounterLatency + 2);
    for (size_t index = 0; index < events.size(); ++index) {
      const uint64_t seen = world.read_counter(static_cast<int>(index)) - base[index];
      if (seen != deltas[index]) {
        world.env.fail(format("%s: event %u counted %llu, expected %llu", step, events[index],
                              (unsigned long long)seen, (unsigned long long)deltas[index]));
      }
    }
    mark();
  }
};

XlateReq request(uint64_t va, int access, bool virt) {
  XlateReq req;
  req.va = va + 0x48;
  req.access = access;
  req.virt = virt;
  return req;
}

}  // namespace

// =============================================================================
// Guest physical pages that differ only in the top bits of the G-stage mode
// =============================================================================

namespace {

void tag_width(Env& env, Mode g_mode) {
  World& world = World::create(env);
  need_hyp(env);
  const int hart = 2 % kNumHarts;
  const unsigned top = g_mode == Mode::Sv48x4 ? 49 : 40;

  // Pages at 0, at bit top-1 and at bit top; addresses past the mode fault
  const std::vector<uint64_t> pages = {0, uint64_t{1} << (top - 1), uint64_t{1} << top};
  std::vector<uint64_t> outside = {uint64_t{1} << (top + 1)};
  if (top + 1 != 50) outside.push_back(uint64_t{1} << 50);
  const int g_space = world.builder.new_space(g_mode);
  for (size_t page = 0; page < pages.size(); ++page) {
    world.builder.map(g_space, pages[page], kOldFrames + 0x1000 * page, 0, model::PTE_LEAF_RWX | model::PTE_U);
  }
  world.builder.take_journal();
  env.csr[hart].vsatp = 0;
  env.csr[hart].hgatp = world.builder.hgatp(g_space, kVmid);
  world.track_purges();

  Counters counters(world, hart, {kEvDtlbMiss, kEvItlbMiss, kEvL2Miss, kEvWalk});
  const uint64_t in_range = pages.size();
  const uint64_t faults = outside.size();
  auto access_all = [&](int port, const std::vector<uint64_t>& addresses) {
    for (uint64_t gpa : addresses) world.translate(hart, port, request(gpa, port == kItlb ? kFetch : kLoad, true));
  };

  // Cold misses, then L1 hits; faults are walked every time
  access_all(kDtlb, pages);
  access_all(kDtlb, outside);
  counters.expect("cold loads", {in_range + faults, 0, in_range + faults, in_range + faults});
  access_all(kDtlb, pages);
  access_all(kDtlb, outside);
  counters.expect("loads again", {faults, 0, faults, faults});

  // ITLB misses that hit the L2
  access_all(kItlb, pages);
  access_all(kItlb, outside);
  counters.expect("fetches", {0, in_range + faults, faults, faults});

  // ADDR in scope VS at the middle page removes that page alone
  Action action = World::addr_action(pages[1], 1);
  action.scope_vs = true;
  action.vmid = kVmid;
  const RingResult ring = world.ring(hart, World::local_targets(1u << hart), {action});
  if (!ring.accepted) env.fail("doorbell refused");
  world.wait_complete(ring.index);
  counters.mark();
  access_all(kDtlb, {pages[0], pages[2]});
  access_all(kItlb, {pages[0], pages[2]});
  counters.expect("kept pages", {0, 0, 0, 0});
  access_all(kDtlb, {pages[1]});
  access_all(kItlb, {pages[1]});
  counters.expect("purged page", {1, 1, 1, 1});

  // L1 flush by clearing the valid flops: every page comes from the L2
  for (int port : {kItlb, kDtlb}) {
    const Signal valid(l1_path(hart, port, "valid_q"));
    valid.write(std::vector<uint32_t>((valid.width() + 31) / 32, 0));
  }
  counters.mark();
  access_all(kDtlb, pages);
  access_all(kItlb, pages);
  counters.expect("after the L1 flush", {in_range, in_range, 0, 0});
  env.note(format("%llu responses checked", (unsigned long long)world.responses_checked));
}

}  // namespace

TB_TEST(review_tag_sv48x4) { tag_width(env, Mode::Sv48x4); }
TB_TEST(review_tag_sv39x4) { tag_width(env, Mode::Sv39x4); }

// =============================================================================
// Requests of an earlier context under a reused ASID or VMID
// =============================================================================

namespace {

enum Reuse { kReuseSatp, kReuseVsatp, kReuseHgatp };

// X is the page of the old request; A4 is unmapped in the old tables
enum Page { kX, kY, kZ, kW, kA1, kA2, kA3, kA4, kPages };

uint64_t page_va(int page) {
  static const uint64_t kOffsets[kPages] = {0x5000, 0x6000, 0x20'5000, 0x4000'0000, 0x8000, 0x9000, 0xA000, 0xB000};
  return kRegion + kOffsets[page];
}

struct Contexts {
  bool     virt = false;
  HartCsr  old_csr;
  HartCsr  new_csr;
  Action   action;
  uint64_t old_lo = 0;                       // host pages of the old tables
  uint64_t old_hi = 0;
};

void map_pages(model::PtBuilder& builder, int space, uint64_t base, bool old_tables) {
  for (int page = 0; page < kPages; ++page) {
    if (old_tables && page == kA4) continue;
    builder.map(space, page_va(page), base + 0x1000 * page, 0, model::PTE_LEAF_RWX);
  }
}

void map_guest_frames(model::PtBuilder& builder, int g_space, uint64_t guest, uint64_t frames) {
  for (int page = 0; page < kPages; ++page) {
    builder.map(g_space, guest + 0x1000 * page, frames + 0x1000 * page, 0, model::PTE_LEAF_RWX | model::PTE_U);
  }
}

Contexts build_contexts(World& world, Reuse reuse) {
  model::PtBuilder& builder = world.builder;
  Contexts out;
  out.virt = reuse != kReuseSatp;
  out.old_lo = builder.alloc_pages(1);
  switch (reuse) {
    case kReuseSatp: {
      const int old_space = builder.new_space(Mode::Sv48);
      map_pages(builder, old_space, kOldFrames, true);
      out.old_hi = builder.alloc_pages(1);
      const int new_space = builder.new_space(Mode::Sv48);
      map_pages(builder, new_space, kNewFrames, false);
      out.old_csr.satp = builder.satp(old_space, kAsid);
      out.new_csr.satp = builder.satp(new_space, kAsid);
      out.action = World::asid_action(kAsid);
      break;
    }
    case kReuseVsatp: {
      const int g_space = builder.new_space(Mode::Sv48x4);
      map_guest_frames(builder, g_space, kOldGuest, kOldFrames);
      map_guest_frames(builder, g_space, kNewGuest, kNewFrames);
      const int old_space = builder.new_space(Mode::Sv48, g_space, 0x1'0000'0000);
      map_pages(builder, old_space, kOldGuest, true);
      out.old_hi = builder.alloc_pages(1);
      const int new_space = builder.new_space(Mode::Sv48, g_space, 0x2'0000'0000);
      map_pages(builder, new_space, kNewGuest, false);
      out.old_csr.vsatp = builder.satp(old_space, kAsid);
      out.new_csr.vsatp = builder.satp(new_space, kAsid);
      out.old_csr.hgatp = out.new_csr.hgatp = builder.hgatp(g_space, kVmid);
      out.action = World::asid_action(kAsid, true, kVmid);
      break;
    }
    case kReuseHgatp: {
      // The guest keeps its vsatp, and its tables move with the G-stage
      const int old_g = builder.new_space(Mode::Sv48x4);
      map_guest_frames(builder, old_g, kOldGuest, kOldFrames);
      const int old_space = builder.new_space(Mode::Sv48, old_g, 0x1'0000'0000);
      map_pages(builder, old_space, kOldGuest, true);
      out.old_hi = builder.alloc_pages(1);
      const int new_g = builder.new_space(Mode::Sv48x4);
      map_guest_frames(builder, new_g, kNewGuest, kNewFrames);
      const int new_space = builder.new_space(Mode::Sv48, new_g, 0x1'0000'0000);
      map_pages(builder, new_space, kNewGuest, false);
      out.old_csr.vsatp = builder.satp(old_space, kAsid);
      out.new_csr.vsatp = builder.satp(new_space, kAsid);
      if (out.old_csr.vsatp != out.new_csr.vsatp) world.env.fail("the two guests have different vsatp values");
      out.old_csr.hgatp = builder.hgatp(old_g, kVmid);
      out.new_csr.hgatp = builder.hgatp(new_g, kVmid);
      out.action.kind = static_cast<uint8_t>(SdKind::Vmid);
      out.action.vmid = kVmid;
      break;
    }
  }
  builder.take_journal();
  return out;
}

void set_context(Env& env, int hart, const HartCsr& csr) {
  env.csr[hart].satp = csr.satp;
  env.csr[hart].vsatp = csr.vsatp;
  env.csr[hart].hgatp = csr.hgatp;
}

// The old request is held in the DTLB wait buffer behind four misses, or is
// an ITLB miss whose walk is reading the old tables
void start_old_requests(World& world, int hart, const Contexts& contexts, bool waiting,
                        const std::shared_ptr<uint64_t>& walks) {
  Env& env = world.env;
  const uint64_t walks_before = *walks;
  if (waiting) {
    CorePort& core = env.core(hart, kDtlb);
    const uint64_t accepted = core.accepted;
    for (int page : {kA1, kA2, kA3, kA4, kX}) core.push(request(page_va(page), kLoad, contexts.virt));
    env.run_until([&] { return core.accepted == accepted + 5 && *walks == walks_before + 4; }, 1000,
                  "four walks with a fifth miss accepted");
    env.run(20);
    if (*walks != walks_before + 4) env.fail("the fifth miss walked while four misses were outstanding");
    if (core.inflight() != 5) env.fail(format("%d DTLB requests in flight, expected 5", core.inflight()));
    return;
  }
  bool reading = false;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    reading = reading || (event.addr >= contexts.old_lo && event.addr < contexts.old_hi);
  };
  env.core(hart, kItlb).push(request(page_va(kX), kFetch, contexts.virt));
  env.run_until([&] { return reading && *walks == walks_before + 1; }, 1000, "a PTE read of the old walk");
  env.axi().on_read_issue = nullptr;
}

// No valid L1 entry of the hart translates to a frame of the old tables. Recorded
// without stopping, so that the new context's answers are checked too.
void expect_no_old_l1(World& world, int hart) {
  const EntryLayout layout(world.build);
  for (int port : {kItlb, kDtlb}) {
    const Signal valid(l1_path(hart, port, "valid_q"));
    for (int index = 0; index < valid.width(); ++index) {
      if (!valid.bit(index)) continue;
      const uint64_t ppn = Signal(l1_path(hart, port, format("entry_q[%d]", index))).field(layout.l1_ppn(), 44);
      if (ppn >= (kOldFrames >> 12) && ppn < (kOldFrames >> 12) + kPages) {
        world.env.fail_later(format("%s entry %d of hart %d holds frame 0x%llx of the old tables after completion",
                              port == kItlb ? "ITLB" : "DTLB", index, hart, (unsigned long long)(ppn << 12)));
      }
    }
  }
}

// Every page under the new context: DTLB loads walk once each, fetches hit the L2
void check_new_context(World& world, int hart, const Contexts& contexts) {
  Counters counters(world, hart, {kEvWalk, kEvL2Miss});
  for (int page = 0; page < kPages; ++page) {
    world.translate(hart, kDtlb, request(page_va(page), kLoad, contexts.virt));
  }
  for (int page = 0; page < kPages; ++page) {
    world.translate(hart, kItlb, request(page_va(page), kFetch, contexts.virt));
  }
  counters.expect("new context", {kPages, kPages});
}

void reuse(Env& env, Reuse kind, bool waiting) {
  World& world = World::create(env);
  if (kind != kReuseSatp) need_hyp(env);
  const int hart = 1 % kNumHarts;
  const Contexts contexts = build_contexts(world, kind);
  set_context(env, hart, contexts.old_csr);
  env.axi().slow.push_back({contexts.old_lo, contexts.old_hi, kSlowLatency});
  const std::shared_ptr<uint64_t> walks = count_walks(env, hart);

  // Old requests outstanding, then the new tables under the same tag and its shootdown
  start_old_requests(world, hart, contexts, waiting, walks);
  set_context(env, hart, contexts.new_csr);
  env.run(4);
  const RingResult ring = world.ring(hart, World::local_targets(1u << hart), {contexts.action});
  if (!ring.accepted) env.fail("doorbell refused");
  world.wait_complete(ring.index);
  const int pending = env.core(hart, kItlb).inflight() + env.core(hart, kDtlb).inflight();
  env.note(format("%d old requests outstanding at completion", pending));
  if (pending == 0) env.fail("every old request was answered before completion, so the case was not reached");

  // Old requests answer from the old tables; nothing of them stays behind
  world.drain();
  env.axi().slow.clear();
  expect_no_old_l1(world, hart);
  check_new_context(world, hart, contexts);
  env.note(format("%llu responses checked", (unsigned long long)world.responses_checked));
}

}  // namespace

// The new context walks a neighbour page while the old request waits, so the
// walk caches hold pointers of the new tables under the reused tag before the
// old request walks. The old request must still give the old tables' frame.
void reuse_after_new_walk(Env& env, Reuse kind) {
  World& world = World::create(env);
  if (kind != kReuseSatp) need_hyp(env);
  const int hart = 1 % kNumHarts;
  const Contexts contexts = build_contexts(world, kind);
  set_context(env, hart, contexts.old_csr);
  env.axi().slow.push_back({contexts.old_lo, contexts.old_hi, kSlowLatency});
  const std::shared_ptr<uint64_t> walks = count_walks(env, hart);

  start_old_requests(world, hart, contexts, true, walks);
  set_context(env, hart, contexts.new_csr);
  env.run(4);
  world.translate(hart, kItlb, request(page_va(kY), kFetch, contexts.virt));
  if (env.core(hart, kDtlb).inflight() == 0) env.fail("the old requests answered before the new walk");

  world.drain();
  env.axi().slow.clear();
  env.note(format("%llu responses checked", (unsigned long long)world.responses_checked));
}

TB_TEST(review_reuse_asid_waiting) { reuse(env, kReuseSatp, true); }
TB_TEST(review_reuse_asid_walking) { reuse(env, kReuseSatp, false); }
TB_TEST(review_reuse_vs_asid_waiting) { reuse(env, kReuseVsatp, true); }
TB_TEST(review_reuse_vs_asid_walking) { reuse(env, kReuseVsatp, false); }
TB_TEST(review_reuse_vmid_waiting) { reuse(env, kReuseHgatp, true); }
TB_TEST(review_reuse_vmid_walking) { reuse(env, kReuseHgatp, false); }
TB_TEST(review_reuse_asid_after_new_walk) { reuse_after_new_walk(env, kReuseSatp); }
TB_TEST(review_reuse_vs_asid_after_new_walk) { reuse_after_new_walk(env, kReuseVsatp); }
TB_TEST(review_reuse_vmid_after_new_walk) { reuse_after_new_walk(env, kReuseHgatp); }

// =============================================================================
// A context that changes and changes back with a miss outstanding
// =============================================================================

TB_TEST(review_context_back) {
  World& world = World::create(env);
  const int hart = 3 % kNumHarts;
  const Contexts contexts = build_contexts(world, kReuseSatp);
  set_context(env, hart, contexts.old_csr);
  const std::shared_ptr<uint64_t> walks = count_walks(env, hart);

  for (int round = 0; round < 2; ++round) {
    env.axi().slow.assign(1, SlowRange{contexts.old_lo, contexts.old_hi, kSlowLatency});
    const int page = round == 0 ? kX : kZ;
    bool reading = false;
    env.axi().on_read_issue = [&](const ReadEvent& event) {
      reading = reading || (event.addr >= contexts.old_lo && event.addr < contexts.old_hi);
    };
    const uint64_t walks_before = *walks;
    env.core(hart, kDtlb).push(request(page_va(page), kLoad, false));
    env.run_until([&] { return reading && *walks > walks_before; }, 1000, "a PTE read of the old walk");
    env.axi().on_read_issue = nullptr;

    // Round 0 changes back within a few cycles, round 1 after a shootdown of the ASID
    set_context(env, hart, contexts.new_csr);
    if (round == 0) {
      env.run(20);
    } else {
      env.run(4);
      const RingResult ring = world.ring(hart, World::local_targets(1u << hart), {contexts.action});
      if (!ring.accepted) env.fail("doorbell refused");
      world.wait_complete(ring.index);
    }
    if (env.core(hart, kDtlb).inflight() == 0) env.fail(format("round %d: the miss answered before the change back", round));
    set_context(env, hart, contexts.old_csr);
    world.drain();
  }

  // Every page under the first context again
  env.axi().slow.clear();
  for (int page = 0; page < kPages; ++page) {
    world.translate(hart, kDtlb, request(page_va(page), kLoad, false));
    world.translate(hart, kItlb, request(page_va(page), kFetch, false));
  }
  env.note(format("%llu responses checked", (unsigned long long)world.responses_checked));
}

// =============================================================================
// A request of the new context in the first cycles after a change, for the
// page of a miss of the old context that a shootdown sends back
// =============================================================================

namespace {

constexpr int kJoinOffsets = 5;
constexpr uint64_t kNewX = kNewFrames + 0x1000 * kX + 0x48;

// Every register whose value changes under the same tag is a reuse
void note_reuses(World& world, const HartCsr& from, const HartCsr& to) {
  world.model->note_context_reuse(model::Register::Satp, from.satp, to.satp);
  world.model->note_context_reuse(model::Register::Vsatp, from.vsatp, to.vsatp, kVmid);
  world.model->note_context_reuse(model::Register::Hgatp, from.hgatp, to.hgatp);
}

bool same_registers(const HartCsr& a, const HartCsr& b) {
  return a.satp == b.satp && a.vsatp == b.vsatp && a.hgatp == b.hgatp;
}

struct Answer {
  Accepted record;
  XlateRsp rsp;
  uint64_t cycle = 0;
};

// Scoreboard failures are recorded and counted, so that every offset runs
std::shared_ptr<int> defer_failures(World& world) {
  Env& env = world.env;
  auto failures = std::make_shared<int>(0);
  env.check = [&env, &world, failures](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
    const std::string error = world.check(record, rsp, cycle);
    if (!error.empty()) {
      ++*failures;
      env.fail_later(format("hart %d %s tag %d va 0x%llx accepted at %llu: %s", record.hart,
                            record.port == kItlb ? "ITLB" : "DTLB", record.tag, (unsigned long long)record.req.va,
                            (unsigned long long)record.accept_cycle, error.c_str()));
    }
    return std::string();
  };
  return failures;
}

// Steps until the port has accepted count requests more, and gives the cycle of the last
uint64_t step_to_accept(Env& env, CorePort& core, uint64_t count, uint64_t limit = 200) {
  const uint64_t target = core.accepted + count;
  for (uint64_t cycles = 0; core.accepted < target; ++cycles) {
    if (cycles >= limit) env.fail("a request of the case was not accepted");
    env.step();
  }
  return env.cycle() - 1;
}

// Frame of a page under the new context, with the request's offset
uint64_t new_frame(int page) { return kNewFrames + 0x1000 * page + 0x48; }

// The two cases of a round: X, mapped by both contexts, on the DTLB, and A4,
// which faults under the old one, on the ITLB
struct JoinCase {
  int      port;
  int      page;
  uint64_t accepted = 0;
  std::string outcome = "not answered";
};

// Gives the new context, which the next round replaces
HartCsr join_round(World& world, Reuse kind, int hart, int offset, const HartCsr* previous,
                   const std::shared_ptr<int>& failures) {
  Env& env = world.env;
  const Contexts contexts = build_contexts(world, kind);

  // Each later round starts clean: its tables take the tags of the previous round
  set_context(env, hart, contexts.old_csr);
  if (previous && !same_registers(*previous, contexts.old_csr)) {
    note_reuses(world, *previous, contexts.old_csr);
    Action all;
    all.kind = static_cast<uint8_t>(SdKind::All);
    all.every = true;
    const RingResult clean = world.ring(hart, World::local_targets(1u << hart), {all});
    if (!clean.accepted) env.fail("doorbell refused");
    world.wait_complete(clean.index);
  }
  env.axi().slow.assign(1, SlowRange{contexts.old_lo, contexts.old_hi, kSlowLatency});

  std::vector<JoinCase> cases = {JoinCase{kDtlb, kX}, JoinCase{kItlb, kA4}};
  auto answers = std::make_shared<std::vector<Answer>>();
  for (const JoinCase& item : cases) {
    env.core(hart, item.port).on_response = [answers](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
      answers->push_back(Answer{record, rsp, cycle});
    };
  }
  auto make = [&](const JoinCase& item) {
    return request(page_va(item.page), item.port == kItlb ? kFetch : kLoad, contexts.virt);
  };
  const int failures_before = *failures;

  // The old misses read the old tables
  bool reading = false;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    reading = reading || (event.addr >= contexts.old_lo && event.addr < contexts.old_hi);
  };
  for (const JoinCase& item : cases) env.core(hart, item.port).push(make(item));
  CorePort& dtlb = env.core(hart, kDtlb);
  CorePort& itlb = env.core(hart, kItlb);
  env.run_until([&] { return reading && dtlb.inflight() == 1 && itlb.inflight() == 1; }, 1000,
                "PTE reads of the old walks");
  env.axi().on_read_issue = nullptr;

  // The new context, and each page under it accepted offset cycles after the change
  if (offset == 0) {
    for (const JoinCase& item : cases) env.core(hart, item.port).push(make(item));
    env.run(1);
  }
  set_context(env, hart, contexts.new_csr);
  note_reuses(world, contexts.old_csr, contexts.new_csr);
  const uint64_t change = env.cycle();
  if (offset > 1) env.run(offset - 1);
  if (offset > 0) {
    for (const JoinCase& item : cases) env.core(hart, item.port).push(make(item));
  }
  std::vector<uint64_t> before;
  for (const JoinCase& item : cases) before.push_back(env.core(hart, item.port).accepted);
  for (uint64_t cycles = 0; cycles < 200; ++cycles) {
    bool all = true;
    for (size_t index = 0; index < cases.size(); ++index) {
      CorePort& core = env.core(hart, cases[index].port);
      if (core.accepted > before[index] && cases[index].accepted == 0) cases[index].accepted = env.cycle() - 1;
      all = all && core.accepted > before[index];
    }
    if (all) break;
    env.step();
  }
  for (const JoinCase& item : cases) {
    if (item.accepted != change + offset) {
      env.fail(format("offset %d: the new request on the %s was accepted %lld cycles after the change", offset,
                      item.port == kItlb ? "ITLB" : "DTLB", (long long)(item.accepted - change)));
    }
  }

  // The shootdown of the reused tag sends the old misses back
  env.run(4);
  const RingResult ring = world.ring(hart, World::local_targets(1u << hart), {contexts.action});
  if (!ring.accepted) env.fail("doorbell refused");
  world.wait_complete(ring.index);
  const uint64_t completion = world.shootdowns[ring.index].completion_cycle;
  for (const Answer& answer : *answers) {
    if (answer.record.accept_cycle < change) {
      env.fail(format("offset %d: an old miss answered before completion, so the case was not reached", offset));
    }
  }

  // After completion the new requests and every later one get the new tables' frame
  world.drain();
  env.axi().slow.clear();
  for (const JoinCase& item : cases) world.translate(hart, item.port, make(item));
  for (const JoinCase& item : cases) env.core(hart, item.port).on_response = nullptr;

  for (JoinCase& item : cases) {
    const uint64_t expected = new_frame(item.page);
    for (const Answer& answer : *answers) {
      if (answer.record.accept_cycle < change || answer.record.port != item.port) continue;
      const bool right = !answer.rsp.fault && answer.rsp.pa == expected;
      if (answer.record.accept_cycle == item.accepted) {
        const std::string seen = right ? "the new tables' frame"
                                 : answer.rsp.fault ? format("fault %d", answer.rsp.cause)
                                 : answer.rsp.pa == kOldFrames + 0x1000 * item.page + 0x48 ? "the old tables' frame"
                                                                                            : "another frame";
        item.outcome = format("answered at %llu with %s", (unsigned long long)answer.cycle, seen.c_str());
      }
      if (answer.cycle >= completion && !right) {
        env.fail_later(format("offset %d: %s request for page %d under the new context accepted at %llu, answered "
                              "at %llu after completion at %llu: expected pa 0x%llx, seen fault %d cause %d pa 0x%llx",
                              offset, item.port == kItlb ? "ITLB" : "DTLB", item.page,
                              (unsigned long long)answer.record.accept_cycle, (unsigned long long)answer.cycle,
                              (unsigned long long)completion, (unsigned long long)expected, answer.rsp.fault,
                              answer.rsp.cause, (unsigned long long)answer.rsp.pa));
      }
    }
  }
  env.note(format("offset %d: change at %llu, completion at %llu; X on the DTLB %s; A4 on the ITLB %s; "
                  "%d scoreboard failures",
                  offset, (unsigned long long)change, (unsigned long long)completion, cases[0].outcome.c_str(),
                  cases[1].outcome.c_str(), *failures - failures_before));
  return contexts.new_csr;
}

void join(Env& env, Reuse kind) {
  World& world = World::create(env);
  if (kind != kReuseSatp) need_hyp(env);
  const int hart = 1 % kNumHarts;
  const std::shared_ptr<int> failures = defer_failures(world);
  HartCsr previous;
  for (int offset = 0; offset < kJoinOffsets; ++offset) {
    previous = join_round(world, kind, hart, offset, offset == 0 ? nullptr : &previous, failures);
  }
  env.note(format("%llu responses checked, %d scoreboard failures", (unsigned long long)world.responses_checked,
                  *failures));
}

}  // namespace

TB_TEST(review_join_satp) { join(env, kReuseSatp); }
TB_TEST(review_join_vsatp) { join(env, kReuseVsatp); }
TB_TEST(review_join_hgatp) { join(env, kReuseHgatp); }

// =============================================================================
// A request of an earlier context that hits an entry of the live context
// =============================================================================

namespace {

// A load of X waits on the old miss of X. The live context then fills X under
// the same ASID through the DTLB (L1 case) or the ITLB (L2 case). When the old
// walk answers, its entry is not written, so the waiter replays and hits the
// live context's DTLB entry, or misses the DTLB and hits the L2.
void earlier_hit(Env& env, bool in_l2) {
  World& world = World::create(env);
  const int hart = 2 % kNumHarts;
  const Contexts contexts = build_contexts(world, kReuseSatp);
  set_context(env, hart, contexts.old_csr);
  env.axi().slow.push_back({contexts.old_lo, contexts.old_hi, kSlowLatency});
  Counters counters(world, hart, {kEvDtlbMiss, kEvItlbMiss, kEvL2Lookup, kEvL2Miss, kEvWalk});

  CorePort& dtlb = env.core(hart, kDtlb);
  auto answers = std::make_shared<std::vector<Answer>>();
  dtlb.on_response = [answers](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
    answers->push_back(Answer{record, rsp, cycle});
  };

  // The old miss and its waiter, both before the first PTE read returns
  bool reading = false;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    reading = reading || (event.addr >= contexts.old_lo && event.addr < contexts.old_hi);
  };
  dtlb.push(request(page_va(kX), kLoad, false));
  dtlb.push(request(page_va(kX), kLoad, false));
  step_to_accept(env, dtlb, 2);
  env.run_until([&] { return reading; }, 1000, "a PTE read of the old walk");
  env.axi().on_read_issue = nullptr;

  // The live context fills X under ASID 5
  set_context(env, hart, contexts.new_csr);
  note_reuses(world, contexts.old_csr, contexts.new_csr);
  env.run(kContextDelay + 2);
  CorePort& live = env.core(hart, in_l2 ? kItlb : kDtlb);
  const uint64_t live_before = live.answered;
  live.push(request(page_va(kX), in_l2 ? kFetch : kLoad, false));
  env.run_until([&] { return live.answered > live_before; }, 5000, "the live request");
  if (live.last_rsp.fault || live.last_rsp.pa != kNewX) {
    env.fail("the live request was not answered from its own tables");
  }
  if (dtlb.inflight() != 2) env.fail("the old loads answered before the live fill, so the case was not reached");

  // The owner answers from its walk, the waiter from the live entry
  world.drain();
  env.axi().slow.clear();
  dtlb.on_response = nullptr;
  std::vector<Answer> old_answers;
  for (const Answer& answer : *answers) {
    if (same_registers(answer.record.csr, contexts.old_csr)) old_answers.push_back(answer);
  }
  if (old_answers.size() != 2) env.fail(format("%zu answers of the old loads, expected 2", old_answers.size()));
  if (old_answers[0].record.id > old_answers[1].record.id) std::swap(old_answers[0], old_answers[1]);
  const Answer& owner = old_answers[0];
  const Answer& waiter = old_answers[1];
  env.note(format("owner answered at %llu with pa 0x%llx, waiter at %llu with pa 0x%llx",
                  (unsigned long long)owner.cycle, (unsigned long long)owner.rsp.pa, (unsigned long long)waiter.cycle,
                  (unsigned long long)waiter.rsp.pa));
  if (waiter.rsp.fault || waiter.rsp.pa != kNewX) {
    env.fail(format("the waiting load of the old context got pa 0x%llx, not the live entry's 0x%llx",
                    (unsigned long long)waiter.rsp.pa, (unsigned long long)kNewX));
  }

  // Misses: the owner and the live fill walk; the waiter's second DTLB miss hits the L2
  if (in_l2) {
    counters.expect("old loads and a live fetch", {2, 1, 3, 2, 2});
  } else {
    counters.expect("old loads and a live load", {2, 0, 2, 2, 2});
  }
  env.note(format("%llu responses checked", (unsigned long long)world.responses_checked));
}

}  // namespace

TB_TEST(review_ctx_hit_l1) { earlier_hit(env, false); }
TB_TEST(review_ctx_hit_l2) { earlier_hit(env, true); }

// =============================================================================
// A context that changes and changes back within the block's delay
// =============================================================================

namespace {

// R2 holds for cycles cycles with misses of R1 outstanding. Both ports present
// a request in every cycle of the change and in the kContextDelay + 1 cycles
// after it: the first a page that hits entries of R1, the others random pages
// (hits, the page of an outstanding miss, cold pages, and A4, which faults in
// R1 alone). Afterwards no entry of R2 may be left: every page is checked
// under R1.
void flip(Env& env, int cycles) {
  World& world = World::create(env);
  const int hart = 3 % kNumHarts;
  const Contexts contexts = build_contexts(world, kReuseSatp);
  set_context(env, hart, contexts.old_csr);

  // Warm pages of R1 in both L1s and the L2
  const std::vector<int> warm = {kY, kZ, kW};
  for (int page : warm) {
    world.translate(hart, kDtlb, request(page_va(page), kLoad, false));
    world.translate(hart, kItlb, request(page_va(page), kFetch, false));
  }

  // Misses of R1 on the old tables
  env.axi().slow.push_back({contexts.old_lo, contexts.old_hi, kSlowLatency});
  bool reading = false;
  env.axi().on_read_issue = [&](const ReadEvent& event) {
    reading = reading || (event.addr >= contexts.old_lo && event.addr < contexts.old_hi);
  };
  CorePort& dtlb = env.core(hart, kDtlb);
  CorePort& itlb = env.core(hart, kItlb);
  dtlb.push(request(page_va(kX), kLoad, false));
  dtlb.push(request(page_va(kA1), kLoad, false));
  itlb.push(request(page_va(kA2), kFetch, false));
  env.run_until([&] { return reading && dtlb.accepted + itlb.accepted >= 2u * warm.size() + 3; }, 1000,
                "old misses");
  env.axi().on_read_issue = nullptr;
  env.run(10);

  // One request a cycle on each port from the first cycle of the change
  const std::vector<int> pool = {kY, kZ, kW, kX, kA1, kA2, kA3, kA4};
  const int count = cycles + kContextDelay + 1;
  for (CorePort* core : {&dtlb, &itlb}) {
    for (int index = 0; index < count; ++index) {
      const int page = index == 0 ? warm[env.random(0, warm.size() - 1)] : pool[env.random(0, pool.size() - 1)];
      core->push(request(page_va(page), core->port == kItlb ? kFetch : kLoad, false));
    }
  }
  const uint64_t dtlb_before = dtlb.accepted;
  const uint64_t itlb_before = itlb.accepted;
  env.run(1);
  set_context(env, hart, contexts.new_csr);
  env.run(cycles);
  set_context(env, hart, contexts.old_csr);
  const uint64_t dtlb_in_change = dtlb.accepted - dtlb_before;
  const uint64_t itlb_in_change = itlb.accepted - itlb_before;
  env.note(format("%d cycles of the second context: %llu DTLB and %llu ITLB requests accepted in them", cycles,
                  (unsigned long long)dtlb_in_change, (unsigned long long)itlb_in_change));
  if (dtlb_in_change != static_cast<uint64_t>(cycles) || itlb_in_change != static_cast<uint64_t>(cycles)) {
    env.fail("a port did not accept a request in every cycle of the change");
  }
  if (dtlb.inflight() + itlb.inflight() == 0) env.fail("no miss outstanding at the change back");

  // Every answer is checked; then nothing of R2 is left
  world.drain();
  env.axi().slow.clear();
  for (int page = 0; page < kPages; ++page) {
    world.translate(hart, kDtlb, request(page_va(page), kLoad, false));
    world.translate(hart, kItlb, request(page_va(page), kFetch, false));
  }
  env.note(format("%llu responses checked", (unsigned long long)world.responses_checked));
}

}  // namespace

TB_TEST(review_ctx_flip_1) { flip(env, 1); }
TB_TEST(review_ctx_flip_2) { flip(env, 2); }
TB_TEST(review_ctx_flip_3) { flip(env, 3); }
