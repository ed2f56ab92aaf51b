// =============================================================================
// tests_hang.cpp : requests that once stayed unanswered
// =============================================================================

#include <memory>
#include <vector>

#include "tb_access.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

constexpr uint16_t kOldAsid   = 5;
constexpr uint16_t kNewAsid   = 6;
constexpr uint16_t kVmid      = 3;
constexpr uint64_t kPage      = 0x12'3440'5000;
constexpr uint64_t kOffset    = 0x48;
constexpr uint64_t kFrames    = 0x9000'0000;
constexpr uint64_t kGuest     = 0x4000'0000;
constexpr uint64_t kAnswerBy  = 2000;

// A store to a clean page (V=0), or a guest fetch of a page whose G-stage leaf
// has no X
enum Case { kCleanStore, kGuestFetch };

struct Contexts {
  HartCsr old_csr;
  HartCsr new_csr;
};

Contexts build(World& world, Case kind) {
  model::PtBuilder& builder = world.builder;
  Contexts out;
  if (kind == kCleanStore) {
    const int old_space = builder.new_space(Mode::Sv48);
    builder.map(old_space, kPage, kFrames, 0, model::PTE_V | model::PTE_R | model::PTE_W | model::PTE_A);
    const int new_space = builder.new_space(Mode::Sv48);
    builder.map(new_space, kPage, kFrames + 0x1000, 0, model::PTE_LEAF_RW);
    out.old_csr.satp = builder.satp(old_space, kOldAsid);
    out.new_csr.satp = builder.satp(new_space, kNewAsid);
  } else {
    const int g_space = builder.new_space(Mode::Sv48x4);
    builder.map(g_space, kGuest, kFrames, 0, model::PTE_LEAF_RW | model::PTE_U);
    builder.map(g_space, kGuest + 0x1000, kFrames + 0x1000, 0, model::PTE_LEAF_RWX | model::PTE_U);
    const int old_space = builder.new_space(Mode::Sv48, g_space, 0x1'0000'0000);
    builder.map(old_space, kPage, kGuest, 0, model::PTE_LEAF_RWX);
    const int new_space = builder.new_space(Mode::Sv48, g_space, 0x2'0000'0000);
    builder.map(new_space, kPage, kGuest + 0x1000, 0, model::PTE_LEAF_RWX);
    out.old_csr.vsatp = builder.satp(old_space, kOldAsid);
    out.new_csr.vsatp = builder.satp(new_space, kNewAsid);
    out.old_csr.hgatp = out.new_csr.hgatp = builder.hgatp(g_space, kVmid);
  }
  builder.take_journal();
  return out;
}

void set_context(Env& env, int hart, const HartCsr& csr) {
  env.csr[hart].satp = csr.satp;
  env.csr[hart].vsatp = csr.vsatp;
  env.csr[hart].hgatp = csr.hgatp;
}

XlateReq request(int access, bool virt) {
  XlateReq req;
  req.va = kPage + kOffset;
  req.access = access;
  req.virt = virt;
  return req;
}

// A load leaves the leaf in the L2, where it needs a walk for the second
// request. The L1 entry of the load is cleared, so that the second request
// misses the L1 and takes the leaf from the L2. Its context changes in the
// cycle after it is accepted, so its miss entry is marked as of a gone context
// before the L2 answers, and the leaf is not written to the L1.
void must_walk_round(World& world, Case kind, int hart) {
  Env& env = world.env;
  const Contexts contexts = build(world, kind);
  const bool virt = kind == kGuestFetch;
  set_context(env, hart, contexts.old_csr);
  env.csr[hart].adue = true;
  env.csr[hart].hadue = true;

  const XlateRsp load = world.translate(hart, kDtlb, request(kLoad, virt));
  if (load.fault) env.fail(format("the load of the round faulted with cause %d", load.cause));
  const Signal valid(l1_path(hart, kDtlb, "valid_q"));
  valid.write(std::vector<uint32_t>((valid.width() + 31) / 32, 0));

  const int port = kind == kGuestFetch ? kItlb : kDtlb;
  CorePort& core = env.core(hart, port);
  const uint64_t accepted = core.accepted;
  const uint64_t answered = core.answered;
  core.push(request(kind == kGuestFetch ? kFetch : kStore, virt));
  env.run_until([&] { return core.accepted > accepted; }, 200, "acceptance of the request");
  set_context(env, hart, contexts.new_csr);
  env.run_until([&] { return core.answered > answered; }, kAnswerBy, "the answer of the request");
  env.note(format("%s: answered %llu cycles after acceptance, fault %d cause %d pa 0x%llx",
                  kind == kGuestFetch ? "guest fetch" : "clean store", (unsigned long long)core.last_latency,
                  core.last_rsp.fault, core.last_rsp.cause, (unsigned long long)core.last_rsp.pa));
  if (kind == kGuestFetch && (!core.last_rsp.fault || core.last_rsp.cause != 20)) {
    env.fail("the guest fetch was not answered with an instruction guest-page fault");
  }
  if (kind == kCleanStore && core.last_rsp.fault) env.fail("the store to the clean page faulted");
  world.drain();
}

}  // namespace

// =============================================================================
// A leaf that needs a walk, answered to a miss of a context that has changed
// =============================================================================

TB_TEST(hang_must_walk_gone_context) {
  World& world = World::create(env);
  must_walk_round(world, kCleanStore, 1 % kNumHarts);
  if (!env.native()) must_walk_round(world, kGuestFetch, 2 % kNumHarts);
  env.note(format("%llu responses checked", (unsigned long long)world.responses_checked));
}
