// =============================================================================
// tests_gone_fault.cpp : earlier-context fetch against a live user entry
// =============================================================================

#include <memory>
#include <string>
#include <vector>

#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

constexpr int      kHart         = 0;
constexpr uint16_t kAsid         = 5;
constexpr uint64_t kPage         = 0x12'3440'5000;
constexpr uint64_t kOldFrame     = 0x9000'0000;
constexpr uint64_t kNewFrame     = 0xA000'0000;
constexpr uint64_t kWaiterOffset = 0x40;
constexpr int      kSlowLatency  = 800;
constexpr uint64_t kChangeAfter  = 20;
constexpr uint64_t kLiveLimit    = 2000;

// The live request of R2 that fills the entry the waiter meets: a U load,
// which leaves the page in the L2 alone, or a U fetch, which also writes the ITLB
enum Live { kLiveLoad, kLiveFetch };

struct Answer {
  Accepted record;
  XlateRsp rsp;
  uint64_t cycle = 0;
};

struct Tables {
  HartCsr  old_csr;
  HartCsr  new_csr;
  uint64_t slow_page = 0;
};

// R1 and R2 under one ASID. P is a supervisor page of R1 and a user page of R2.
Tables build(World& world) {
  model::PtBuilder& builder = world.builder;
  Tables out;
  const int old_space = builder.new_space(Mode::Sv48);
  builder.map(old_space, kPage, kOldFrame, 0, model::PTE_LEAF_RWX);
  const int new_space = builder.new_space(Mode::Sv48);
  builder.map(new_space, kPage, kNewFrame, 0, model::PTE_LEAF_RWX | model::PTE_U);
  builder.take_journal();
  out.old_csr.satp = builder.satp(old_space, kAsid);
  out.new_csr.satp = builder.satp(new_space, kAsid);
  out.slow_page = builder.pte_addr(old_space, kPage, 0) & ~uint64_t{0xFFF};
  return out;
}

XlateReq request(uint64_t offset, int access, bool user) {
  XlateReq req;
  req.va = kPage + offset;
  req.access = access;
  req.priv_u = user;
  return req;
}

std::string describe(const Answer& answer, uint64_t offset) {
  if (answer.rsp.fault) return format("fault cause %d", answer.rsp.cause);
  if (answer.rsp.pa == kOldFrame + offset) return format("pa 0x%llx (R1)", (unsigned long long)answer.rsp.pa);
  if (answer.rsp.pa == kNewFrame + offset) return format("pa 0x%llx (R2)", (unsigned long long)answer.rsp.pa);
  return format("pa 0x%llx (neither table)", (unsigned long long)answer.rsp.pa);
}

// An old fetch may take R1's frame or, from R2's entry, R2's frame, never a fault
bool permitted(const Answer& answer, uint64_t offset) {
  return !answer.rsp.fault && (answer.rsp.pa == kOldFrame + offset || answer.rsp.pa == kNewFrame + offset);
}

// The owner fetch misses on P under R1 and the waiter fetch waits on the same
// miss. R2 takes the ASID, and after its ASID action a live U request of P
// fills an entry of R2. R1's leaf table is slow, so the owner answers after
// that fill and the waiter replays onto the entry of R2.
void gone_fault(Env& env, Live live) {
  World& world = World::create(env);
  const Tables tables = build(world);
  const char* name = live == kLiveLoad ? "L2 entry" : "ITLB entry";
  env.csr[kHart].satp = tables.old_csr.satp;
  env.run(kContextDelay + 1);
  env.axi().slow.push_back({tables.slow_page, tables.slow_page + 0x1000, kSlowLatency});

  // Scoreboard errors are kept, so that the test's own report comes first
  auto errors = std::make_shared<std::vector<std::string>>();
  env.check = [&world, errors](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
    const std::string error = world.check(record, rsp, cycle);
    if (!error.empty()) {
      errors->push_back(format("hart %d %s tag %d va 0x%llx accepted at %llu, answered at %llu: %s", record.hart,
                               record.port == kItlb ? "ITLB" : "DTLB", record.tag,
                               (unsigned long long)record.req.va, (unsigned long long)record.accept_cycle,
                               (unsigned long long)cycle, error.c_str()));
    }
    return std::string();
  };

  CorePort& itlb = env.core(kHart, kItlb);
  CorePort& dtlb = env.core(kHart, kDtlb);
  auto answers = std::make_shared<std::vector<Answer>>();
  for (CorePort* core : {&itlb, &dtlb}) {
    core->on_response = [answers](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
      answers->push_back(Answer{record, rsp, cycle});
    };
  }

  // Owner and waiter, accepted in consecutive cycles
  const uint64_t first_id = env.next_request_id;
  itlb.push(request(0, kFetch, false));
  itlb.push(request(kWaiterOffset, kFetch, false));
  const uint64_t accepted = itlb.accepted;
  env.run_until([&] { return itlb.accepted == accepted + 2; }, 200, "acceptance of the two fetches");
  const uint64_t first_accept = env.cycle() - 2;

  // R2 under the same ASID, then its ASID action
  env.run(first_accept + kChangeAfter - env.cycle());
  if (itlb.inflight() != 2) env.fail("a fetch of R1 was answered early, so its miss was not slow");
  env.csr[kHart].satp = tables.new_csr.satp;
  world.model->note_context_reuse(model::Register::Satp, tables.old_csr.satp, tables.new_csr.satp);
  const uint64_t change = env.cycle();
  const RingResult ring = world.ring(kHart, World::local_targets(1u << kHart), {World::asid_action(kAsid)});
  if (!ring.accepted) env.fail("doorbell refused");
  world.wait_complete(ring.index);
  const uint64_t completion = world.shootdowns[ring.index].completion_cycle;
  if (itlb.inflight() != 2) {
    env.fail(format("%d fetches of R1 outstanding at completion, expected 2, so the case was not reached",
                    itlb.inflight()));
  }

  // The live fill of R2
  CorePort& filler = live == kLiveLoad ? dtlb : itlb;
  const uint64_t live_id = env.next_request_id;
  filler.push(request(0, live == kLiveLoad ? kLoad : kFetch, true));
  const Answer* fill = nullptr;
  env.run_until(
      [&] {
        for (const Answer& answer : *answers) {
          if (answer.record.id == live_id) fill = &answer;
        }
        return fill != nullptr;
      },
      kLiveLimit, "the answer of the live request");
  const Answer live_answer = *fill;
  if (live_answer.rsp.fault || live_answer.rsp.pa != kNewFrame) {
    env.fail(format("the live U %s of R2 was answered at %llu with %s, expected pa 0x%llx",
                    live == kLiveLoad ? "load" : "fetch", (unsigned long long)live_answer.cycle,
                    describe(live_answer, 0).c_str(), (unsigned long long)kNewFrame));
  }
  world.drain();
  env.axi().slow.clear();
  itlb.on_response = nullptr;
  dtlb.on_response = nullptr;

  // Owner and waiter by acceptance order
  const Answer* owner = nullptr;
  const Answer* waiter = nullptr;
  for (const Answer& answer : *answers) {
    if (answer.record.id == first_id) owner = &answer;
    if (answer.record.id == first_id + 1) waiter = &answer;
  }
  if (!owner || !waiter) env.fail("an answer of the two fetches of R1 is missing");
  if (owner->record.accept_cycle + 1 != waiter->record.accept_cycle) {
    env.fail(format("the fetches of R1 were accepted at %llu and %llu, not in consecutive cycles",
                    (unsigned long long)owner->record.accept_cycle, (unsigned long long)waiter->record.accept_cycle));
  }
  env.note(format("%s: fetches accepted at %llu (tag %d) and %llu (tag %d), satp changed at %llu, completion at "
                  "%llu, live request answered at %llu",
                  name, (unsigned long long)owner->record.accept_cycle, owner->record.tag,
                  (unsigned long long)waiter->record.accept_cycle, waiter->record.tag, (unsigned long long)change,
                  (unsigned long long)completion, (unsigned long long)live_answer.cycle));
  env.note(format("%s: owner answered at %llu with %s, waiter at %llu with %s", name,
                  (unsigned long long)owner->cycle, describe(*owner, 0).c_str(), (unsigned long long)waiter->cycle,
                  describe(*waiter, kWaiterOffset).c_str()));

  // Each fetch takes a frame of R1 or R2, the waiter after R2's entry exists
  if (!permitted(*waiter, kWaiterOffset)) {
    env.fail_later(format("waiting fetch (tag %d, va 0x%llx) answered at cycle %llu with %s, expected pa 0x%llx or "
                          "0x%llx",
                          waiter->record.tag, (unsigned long long)waiter->record.req.va,
                          (unsigned long long)waiter->cycle, describe(*waiter, kWaiterOffset).c_str(),
                          (unsigned long long)(kOldFrame + kWaiterOffset),
                          (unsigned long long)(kNewFrame + kWaiterOffset)));
  }
  if (!permitted(*owner, 0)) {
    env.fail_later(format("owning fetch (tag %d, va 0x%llx) answered at cycle %llu with %s, expected pa 0x%llx or "
                          "0x%llx",
                          owner->record.tag, (unsigned long long)owner->record.req.va,
                          (unsigned long long)owner->cycle, describe(*owner, 0).c_str(),
                          (unsigned long long)kOldFrame, (unsigned long long)kNewFrame));
  }
  if (waiter->cycle <= live_answer.cycle) {
    env.fail_later(format("the waiting fetch was answered at %llu, before the live request at %llu, so the case "
                          "was not reached",
                          (unsigned long long)waiter->cycle, (unsigned long long)live_answer.cycle));
  }

  // Nothing of R1 is left for R2: its S fetch of a U page faults
  const XlateRsp after = world.translate(kHart, kItlb, request(kWaiterOffset, kFetch, false));
  if (!after.fault || after.cause != 12) {
    env.fail_later(format("an S fetch of P under R2 gave fault %d cause %d pa 0x%llx, expected cause 12",
                          after.fault, after.cause, (unsigned long long)after.pa));
  }
  for (const std::string& error : *errors) {
    env.note("scoreboard: " + error);
    env.fail_later(error);
  }
  env.note(format("%llu responses checked, %zu scoreboard errors", (unsigned long long)world.responses_checked,
                  errors->size()));
}

}  // namespace

// =============================================================================
// A waiter of an earlier context that meets a live user entry
// =============================================================================

TB_TEST(review_gone_fault_l2) { gone_fault(env, kLiveLoad); }
TB_TEST(review_gone_fault_l1) { gone_fault(env, kLiveFetch); }
