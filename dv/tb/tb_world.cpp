// =============================================================================
// tb_world.cpp : memory, model, scoreboard and shootdown checker
// =============================================================================

#include "tb_world.h"

#include <algorithm>
#include <array>
#include <cstring>
#include <deque>
#include <map>

#include "tb_access.h"

namespace tb {

namespace {

constexpr int kSdWriteId = 8;

model::HartCtx to_ctx(const HartCsr& csr) {
  model::HartCtx out;
  out.satp = csr.satp;
  out.vsatp = csr.vsatp;
  out.hgatp = csr.hgatp;
  out.sum = csr.sum;
  out.mxr = csr.mxr;
  out.vsum = csr.vsum;
  out.vmxr = csr.vmxr;
  out.adue = csr.adue;
  out.hadue = csr.hadue;
  return out;
}

bool same_csr(const HartCsr& a, const HartCsr& b) {
  return a.satp == b.satp && a.vsatp == b.vsatp && a.hgatp == b.hgatp && a.sum == b.sum && a.mxr == b.mxr &&
         a.vsum == b.vsum && a.vmxr == b.vmxr && a.adue == b.adue && a.hadue == b.hadue;
}

}  // namespace

// =============================================================================
// Setup
// =============================================================================

World& World::create(Env& env, int reset_cycles) {
  auto world = std::make_shared<World>(env, reset_cycles);
  env.attachment = world;
  return *world;
}

World::World(Env& environment, int reset_cycles)
    : env(environment), builder(mem, kTablePool, kTablePoolSize) {
  env.axi().memory = &mem;
  env.axi().on_write = [this](const WriteEvent& event) { on_write(event); };
  env.axi().on_read_done = [this](const ReadEvent& event) { on_read_done(event); };
  env.axi().on_bresp = [this](int id, int, uint64_t) {
    if (id != kSdWriteId) return;
    if (sd_writes_.empty()) this->env.fail("write response on ID 8 with no write outstanding");
    const int index = sd_writes_.front();
    sd_writes_.pop_front();
    if (index >= 0) shootdowns[index].freed = true;
  };
  env.check = [this](const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
    return check(record, rsp, cycle);
  };
  env.event_stamp = [this] { return model ? model->stamp() : 0; };

  // Context history, one entry for each change of a hart's inputs
  contexts_ = std::make_shared<std::vector<HartContexts>>(kNumHarts);
  std::weak_ptr<std::vector<HartContexts>> contexts = contexts_;
  env.samplers.push_back([this, contexts] {
    const auto history = contexts.lock();
    if (!history) return;
    const uint64_t now = this->env.cycle();
    for (int hart = 0; hart < kNumHarts; ++hart) {
      HartContexts& own = (*history)[hart];
      const HartCsr& inputs = this->env.csr[hart];
      if (own.held.empty() || !same_csr(own.held.back().csr, inputs)) own.held.push_back(HeldContext{now, inputs});

      // Contexts that a request was accepted with, which alone can fill an entry
      const uint64_t accepted = accepted_by(hart);
      if (this->env.in_reset()) {
        own.sampled.clear();
      } else if (accepted != own.accepted) {
        bool known = false;
        for (const HartCsr& csr : own.sampled) known = known || same_csr(csr, inputs);
        if (!known) own.sampled.push_back(inputs);
      }
      own.accepted = accepted;

      // Values that no request in flight can meet
      const uint64_t oldest = std::min({now, this->env.core(hart, kItlb).oldest_accept(),
                                        this->env.core(hart, kDtlb).oldest_accept()});
      const uint64_t keep = oldest > uint64_t(kContextDelay) ? oldest - kContextDelay : 0;
      while (own.held.size() > 1 && own.held[1].cycle <= keep) own.held.pop_front();
    }
  });

  env.reset(reset_cycles);

  // Identity and build; the build is taken from BUILD unless the harness was compiled for one
  const ApbResult id = env.apb().read(kRegId);
  const ApbResult info = env.apb().read(kRegBuild);
  if (id.error || id.data != kIdValue) {
    env.fail(format("ID register reads 0x%08x (error %d), expected 0x%08x", id.data, id.error, kIdValue));
  }
  const bool hyp = info.data & 1;
#ifdef TB_NATIVE
  if (hyp) env.fail(format("BUILD register 0x%08x gives HYP, the harness was compiled for NATIVE", info.data));
#endif
  env.set_native(!hyp);
  build = env.native() ? model::Build::Native : model::Build::Hyp;
  if (((info.data >> 8) & 0xFF) != uint32_t(kNumHarts)) {
    env.fail(format("BUILD register 0x%08x does not give %d harts", info.data, kNumHarts));
  }
  cluster = (info.data >> 16) & 7;
  if (cluster != (env.dut().cluster_id_i & 7u)) {
    env.fail(format("BUILD register 0x%08x gives cluster %u, the strap is %u", info.data, cluster,
                    unsigned(env.dut().cluster_id_i)));
  }
  const uint32_t modes = info.data & (kBuildSv57 | kBuildSv57x4);
  const uint32_t expected_modes = hyp ? kBuildSv57 | kBuildSv57x4 : kBuildSv57;
  if ((info.data >> 24) != kBuildRelease || modes != expected_modes) {
    env.fail(format("BUILD register 0x%08x gives release %u.%u and Sv57 bits %u, the %s build of release %u.%u "
                    "reads bits %u",
                    info.data, info.data >> 28, info.data >> 24 & 0xF, modes >> 1, hyp ? "HYP" : "NATIVE",
                    kBuildRelease >> 4, kBuildRelease & 0xF, expected_modes >> 1));
  }
  model.reset(new model::PtModel(mem, build, kNumHarts, cluster));
  model->hyp_sv57 = hyp && (info.data & kBuildSv57x4) != 0;
  cover_run(format("%s-%s-%llu", env.native() ? "native" : "hyp", env.options.test.c_str(),
                   (unsigned long long)env.options.seed));
  plan_ = std::make_shared<Plan>();
  std::weak_ptr<Plan> plan = plan_;
  env.samplers.push_back([this, plan] {
    if (!plan.expired()) plan_sample();
  });
  env.final_checks.push_back([this] {
    this->env.run_until([this] { return outstanding_shootdowns() == 0; }, 50000, "completion of every request");
  });
  online_mask = all_harts_mask();
}

// =============================================================================
// Translation scoreboard
// =============================================================================

model::XlateReq World::to_model(const XlateReq& req, int tag) {
  model::XlateReq out;
  out.tag = static_cast<uint8_t>(tag);
  out.vaddr = req.va;
  out.access = static_cast<model::Access>(req.access);
  out.priv_u = req.priv_u;
  out.virt = req.virt;
  out.hlvx = req.hlvx;
  return out;
}

// Distinct values of the hart's inputs in the cycles first to last whose
// translation registers for V=virt a request of the hart was accepted with
std::vector<HartCsr> World::live_between(int hart, bool virt, uint64_t first, uint64_t last) const {
  auto same_tables = [virt](const HartCsr& a, const HartCsr& b) {
    return virt ? a.vsatp == b.vsatp && a.hgatp == b.hgatp : a.satp == b.satp;
  };
  std::vector<HartCsr> live;
  const HartContexts& own = (*contexts_)[hart];
  for (size_t index = 0; index < own.held.size(); ++index) {
    const HartCsr& inputs = own.held[index].csr;
    const bool before = index + 1 < own.held.size() && own.held[index + 1].cycle <= first;
    if (before || own.held[index].cycle > last) continue;
    bool sampled = false;
    bool known = false;
    for (const HartCsr& csr : own.sampled) sampled = sampled || same_tables(csr, inputs);
    for (const HartCsr& csr : live) known = known || same_csr(csr, inputs);
    if (sampled && !known) live.push_back(inputs);
  }
  return live;
}

std::string World::check(const Accepted& record, const XlateRsp& rsp, uint64_t cycle) {
  if (!check_responses) return "";
  const model::HartCtx ctx = to_ctx(record.csr);

  // Live contexts. A fill from the acceptance on may still compare against
  // inputs up to kContextDelay cycles old, and an entry must be written before
  // the cycle of the answer that reads it.
  const uint64_t first = record.accept_cycle > uint64_t(kContextDelay) ? record.accept_cycle - kContextDelay : 0;
  std::vector<model::HartCtx> live;
  for (const HartCsr& csr : live_between(record.hart, record.req.virt && !env.native(), first, cycle - 1)) live.push_back(to_ctx(csr));
  model::XlateRsp seen;
  seen.tag = static_cast<uint8_t>(record.tag);
  seen.fault = rsp.fault;
  seen.paddr = rsp.pa;
  seen.cause = static_cast<uint8_t>(rsp.cause);
  seen.tval = rsp.tval;
  seen.tval2 = rsp.tval2;
  seen.implicit = rsp.implicit;
  ++responses_checked;
  const model::CheckResult result =
      model->check_response(record.hart, ctx, to_model(record.req, record.tag), seen, record.event_stamp, live);
  if (result.ok && shadow && !rsp.fault) {
    const model::WalkResult walk = model->walk(ctx, to_model(record.req, record.tag));
    const bool vs_bare = record.req.virt && (ctx.vsatp >> 60) == 0;
    shadow->note_answer(record.hart, record.port, walk, vs_bare, cycle - record.accept_cycle <= 2);
  }
  return result.ok ? "" : result.message;
}

XlateRsp World::translate(int hart, int port, const XlateReq& req, uint64_t* latency, uint64_t limit) {
  CorePort& core = env.core(hart, port);
  const uint64_t before = core.answered;
  core.push(req);
  env.run_until([&] { return core.answered > before && core.queued() == 0 && core.inflight() == 0; }, limit,
                "translation");
  if (latency) *latency = core.last_latency;
  return core.last_rsp;
}

void World::drain(uint64_t limit) {
  env.run_until([&] { return env.all_cores_idle(); }, limit, "translation drain");
}

void World::commit_tables() { model->note_table_change(builder); }

// =============================================================================
// Shootdown requests
// =============================================================================

model::TargetMask World::local_targets(uint32_t harts) {
  model::TargetMask mask{};
  for (int hart = 0; hart < kNumHarts; ++hart) {
    if (harts >> hart & 1) model::set_target(mask, hart);
  }
  return mask;
}

model::TargetMask World::own_targets(uint32_t harts) const {
  model::TargetMask mask{};
  for (int hart = 0; hart < kNumHarts; ++hart) {
    if (harts >> hart & 1) model::set_target(mask, model::SD_CLUSTER_HARTS * cluster + hart);
  }
  return mask;
}

model::Action World::addr_action(uint64_t va, unsigned pages, bool use_asid, uint16_t asid) {
  model::Action action;
  action.kind = static_cast<uint8_t>(model::SdKind::Addr);
  action.pages = static_cast<uint16_t>(pages);
  action.address = va;
  action.use_asid = use_asid;
  action.asid = asid;
  return action;
}

model::Action World::asid_action(uint16_t asid, bool scope_vs, uint16_t vmid) {
  model::Action action;
  action.kind = static_cast<uint8_t>(model::SdKind::Asid);
  action.asid = asid;
  action.scope_vs = scope_vs;
  action.vmid = vmid;
  return action;
}

uint64_t World::alloc_payload() {
  const uint64_t base = next_payload;
  next_payload += 256;
  return base;
}

int World::outstanding_shootdowns() const {
  int count = 0;
  for (const Shootdown& shootdown : shootdowns) count += !shootdown.completed;
  return count;
}

RingResult World::ring(int initiator, const model::TargetMask& targets, const std::vector<model::Action>& actions,
                       uint64_t base, bool payload_error) {
  if (base == 0) base = alloc_payload();
  return ring_page(initiator, targets, actions, base, payload_error, true);
}

RingResult World::ring_bell(int initiator, const model::TargetMask& targets,
                            const std::vector<model::Action>& actions, uint64_t base) {
  return ring_page(initiator, targets, actions, base, false, false);
}

RingResult World::ring_page(int initiator, const model::TargetMask& targets,
                            const std::vector<model::Action>& actions, uint64_t base, bool payload_error,
                            bool write_page) {
  // Payload and a cleared completion record
  model::write_payload(mem, base, actions);
  for (uint64_t offset = 128; offset < 176; offset += 8) mem.write64(base + offset, 0);

  model::SdRequest request;
  request.targets = targets;
  request.actions = actions;
  request.payload_error = payload_error;
  if (payload_error) mem.add_error_range(base, 128, true, false);

  // Slots still held: requests whose completion write has not been answered
  unsigned in_use = 0;
  for (const Shootdown& shootdown : shootdowns) in_use += !shootdown.freed;
  const uint8_t refusal = model::doorbell_refusal(request, kNumHarts, cluster, in_use);

  ApbDriver& apb = env.apb();
  auto checked = [&](uint32_t addr, uint32_t data) {
    const ApbResult result = apb.write(addr, data);
    if (result.error) env.fail(format("command page write to 0x%x refused", addr));
    if (result.wait_states != 2) env.fail(format("command page write took %d wait states, expected 2", result.wait_states));
  };
  if (write_page) {
    checked(cmd_reg(initiator, kCmdPayloadLo), static_cast<uint32_t>(base & 0xFFFFFF00u));
    checked(cmd_reg(initiator, kCmdPayloadHi), static_cast<uint32_t>(base >> 32));
    for (int word = 0; word < 4; ++word) {
      const uint64_t half = targets[word / 2];
      checked(cmd_reg(initiator, kCmdTarget0 + 4 * word), static_cast<uint32_t>(half >> (32 * (word % 2))));
    }
  }
  const ApbResult bell = apb.write(cmd_reg(initiator, kCmdDoorbell), static_cast<uint32_t>(actions.size()));

  RingResult result;
  result.accepted = !bell.error;

  // Tracked before the next APB access, so that a fast payload read finds it
  if (result.accepted) {
    if (refusal != 0) env.fail(format("doorbell accepted, expected refusal with reason %u", unsigned(refusal)));
    Shootdown shootdown;
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if ((returning_ >> hart & 1) && accepted_by(hart) > accepted_at_return_[hart]) returning_ &= ~(1u << hart);
    }
    shootdown.model_id = model->note_doorbell(request, returning_);
    shootdown.seq = model->sequence(shootdown.model_id);
    shootdown.initiator = initiator;
    shootdown.base = base;
    shootdown.request = request;
    shootdown.doorbell_cycle = bell.cycle;
    shootdowns.push_back(shootdown);
    result.index = static_cast<int>(shootdowns.size() - 1);
    plan_doorbell(result.index);
  }

  const ApbResult status = apb.read(cmd_reg(initiator, kCmdStatus));
  result.status = status.data;
  if (!result.accepted) {
    const uint32_t reason = (status.data >> 16) & 7;
    if (refusal == 0) env.fail(format("doorbell of hart %d refused with reason %u", initiator, reason));
    if (reason != refusal) {
      env.fail(format("doorbell refused with reason %u, expected %u", reason, unsigned(refusal)));
    }
    return result;
  }
  const uint16_t seq = shootdowns[result.index].seq;
  if ((status.data & 0xFFFF) != seq) {
    env.fail(format("STATUS gives sequence %u, expected %u", status.data & 0xFFFF, unsigned(seq)));
  }
  return result;
}

void World::wait_complete(int index, uint64_t limit) {
  env.run_until([&] { return shootdowns[index].completed; }, limit, "shootdown completion");
  if (shadow) check_purge_counts();
}

void World::wait_all_complete(uint64_t limit) {
  env.run_until([&] { return outstanding_shootdowns() == 0; }, limit, "shootdown completions");
  if (shadow) check_purge_counts();
}

void World::note_reset() {
  for (Shootdown& shootdown : shootdowns) {
    if (shootdown.completed && shootdown.freed) continue;
    shootdown.abandoned = true;
    shootdown.completed = true;
    shootdown.freed = true;
  }
  sd_writes_.clear();
  returning_ = 0;
  model->note_reset();
  online_mask = all_harts_mask();
}

uint64_t World::accepted_by(int hart) const {
  return env.core(hart, kItlb).accepted + env.core(hart, kDtlb).accepted;
}

void World::set_online(uint32_t mask) {
  const ApbResult result = env.apb().write(kRegOnline, mask);
  if (result.error) env.fail("ONLINE write refused");

  // A target of a request in flight changes state
  for (int hart = 0; hart < kNumHarts; ++hart) {
    if (((mask ^ online_mask) >> hart & 1) == 0) continue;
    for (const Shootdown& shootdown : shootdowns) {
      if (shootdown.completed || !model::target_bit(shootdown.request.targets, model::SD_CLUSTER_HARTS * cluster + hart)) {
        continue;
      }
      cover(mask >> hart & 1 ? "online_during_request" : "offline_during_request");
      break;
    }
  }

  // A hart is back for certain once its ports have opened again
  for (int hart = 0; hart < kNumHarts; ++hart) {
    const uint32_t bit = 1u << hart;
    if ((mask & bit) && !(online_mask & bit)) {
      returning_ |= bit;
      accepted_at_return_[hart] = accepted_by(hart);
    } else if (!(mask & bit)) {
      returning_ &= ~bit;
    }
  }
  online_mask = mask;
  model->note_online(mask);
}

void World::select_counter(int counter, uint32_t select) {
  if (env.apb().write(cnt_sel_reg(counter), select).error) env.fail(format("CNT_SEL[%d] write refused", counter));
}

uint64_t World::read_counter(int counter) {
  const ApbResult low = env.apb().read(cnt_lo_reg(counter));
  const ApbResult high = env.apb().read(cnt_hi_reg(counter));
  if (low.error || high.error) env.fail(format("counter %d read refused", counter));
  return uint64_t(high.data & 0xFFFF) << 32 | low.data;
}

// =============================================================================
// Purge counts
// =============================================================================

namespace {

constexpr int kPurgedCounter = 6;
constexpr int kOverpurgedCounter = 7;

}  // namespace

void World::track_purges() {
  shadow.reset(new model::TlbShadow(build, kNumHarts));
  select_counter(kPurgedCounter, cnt_select(kEvPurged, 0, true));
  select_counter(kOverpurgedCounter, cnt_select(kEvOverpurged, 0, true));
  env.final_checks.push_back([this] { check_purge_counts(); });
}

void World::check_purge_counts() {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    if (!shadow->exact(hart)) {
      env.note(format("hart %d may have evicted entries, purge counts not checked", hart));
      return;
    }
  }
  env.run(kCounterLatency + 2);
  const uint64_t purged = read_counter(kPurgedCounter);
  const uint64_t overpurged = read_counter(kOverpurgedCounter);
  const model::PurgeCount& expected = purges_expected;
  const bool purged_ok = purged >= expected.purged && purged <= expected.purged + expected.maybe_purged;
  const bool overpurged_ok =
      overpurged >= expected.overpurged && overpurged <= expected.overpurged + expected.maybe_overpurged;
  if (!purged_ok || !overpurged_ok) {
    env.fail(format("after %d shootdowns PURGED reads %llu and OVERPURGED %llu, expected %llu (up to %llu more) and "
                    "%llu (up to %llu more)",
                    int(std::count_if(shootdowns.begin(), shootdowns.end(),
                                      [](const Shootdown& shootdown) { return shootdown.completed; })),
                    (unsigned long long)purged, (unsigned long long)overpurged, (unsigned long long)expected.purged,
                    (unsigned long long)expected.maybe_purged, (unsigned long long)expected.overpurged,
                    (unsigned long long)expected.maybe_overpurged));
  }
  env.note(format("PURGED %llu, OVERPURGED %llu", (unsigned long long)purged, (unsigned long long)overpurged));
  ++purge_checks;
}

namespace {

// What one executed action did to one hart's shadow, for the cover points
struct ActionView {
  model::Action action;
  bool removed[3] = {};
  std::vector<uint64_t> superpages[3];
  bool kept_global = false;
  bool combined = false;
  bool mega = false;
  bool giga = false;

  void observe(model::TlbArray which, const model::ShadowEntry& entry, const model::Action& executed, bool gone) {
    action = executed;
    const auto kind = static_cast<model::SdKind>(executed.kind);
    const uint64_t first = executed.address & ~uint64_t{0xFFF};
    const uint64_t last = first + uint64_t{executed.pages} * 0x1000 - 1;
    if (!gone) {
      const bool in_scope = entry.virt == executed.scope_vs && (!entry.virt || entry.vmid == executed.vmid);
      kept_global |= kind == model::SdKind::Asid && entry.global && !entry.vs_bare && in_scope;
      return;
    }
    removed[unsigned(which)] = true;
    if (kind == model::SdKind::Addr && !entry.frag && entry.shift >= 21) {
      superpages[unsigned(which)].push_back(entry.base);
      mega |= executed.pages == 1 && entry.shift == 21;
      giga |= executed.pages == 1 && entry.shift == 30;
    }
    if (kind == model::SdKind::Gpa && entry.virt && entry.g_shift < 64 &&
        (executed.every || entry.vmid == executed.vmid)) {
      const uint64_t end = entry.gpa + ((uint64_t{1} << entry.g_shift) - 1);
      combined |= entry.gpa <= last && first <= end;
    }
  }

  void report() const {
    static const char* const kKinds[] = {"addr", "asid", "gpa", "vmid", "all"};
    static const char* const kArrays[] = {"itlb", "dtlb", "l2"};
    if (action.kind > 4) return;
    for (unsigned which = 0; which < 3; ++which) {
      if (removed[which]) cover(format("purge_%s_%s", kKinds[action.kind], kArrays[which]));
      std::vector<uint64_t> bases = superpages[which];
      std::sort(bases.begin(), bases.end());
      if (std::unique(bases.begin(), bases.end()) - bases.begin() >= 2) cover("addr_straddles_superpages");
    }
    if (mega) cover("addr_4k_removes_2m");
    if (giga) cover("addr_4k_removes_1g");
    if (kept_global) cover("asid_keeps_global");
    if (combined) cover("gpa_removes_combined");
  }
};

}  // namespace

// Applies a completed request to the shadow of every hart that applied it
void World::apply_to_shadow(const Shootdown& shootdown) {
  const std::vector<uint8_t>& status = shootdown.status_bytes;
  auto apply = [&](int hart, const model::Action& action) {
    ActionView view;
    purges_expected += shadow->apply(hart, action,
                                     [&view](model::TlbArray which, const model::ShadowEntry& entry,
                                             const model::Action& executed,
                                             bool removed) { view.observe(which, entry, executed, removed); });
    view.report();
  };
  for (int hart = 0; hart < kNumHarts; ++hart) {
    if (!model::target_bit(shootdown.request.targets, hart)) continue;
    if (status.size() < 32 || model::status_of(status.data(), hart) != model::ST_DONE) continue;
    if (shootdown.request.payload_error) {
      model::Action all;
      all.kind = static_cast<uint8_t>(model::SdKind::All);
      all.every = true;
      apply(hart, all);
      continue;
    }
    for (const model::Action& action : shootdown.request.actions) apply(hart, action);
  }
}

// =============================================================================
// Cover points of the test plan and send-backs
// =============================================================================

namespace {

enum LinkType : unsigned { kLinkReq = 1, kLinkAck = 2, kLinkHello = 3, kLinkHelloAck = 4 };
constexpr int kClusters = 8;
constexpr uint64_t kNever = ~uint64_t{0};

#ifdef TB_NETLIST
constexpr bool kRtlSignals = false;
#else
constexpr bool kRtlSignals = true;
#endif

const char* link_name(unsigned type) {
  static const char* const kNames[] = {"req", "ack", "hello", "hello_ack"};
  return kNames[type - 1];
}

}  // namespace

struct World::Plan {
  // Walk handshakes of each slice. A netlist has none, so there the points
  // they feed are left uncounted.
  Signal walk_valid{"walk_valid", kRtlSignals};
  Signal walk_ready{"walk_ready", kRtlSignals};
  Signal rsp_valid{"walk_rsp_valid", kRtlSignals};
  uint64_t walks_asked[kNumHarts] = {};
  uint64_t walks_answered[kNumHarts] = {};
  std::map<int, std::array<uint64_t, kNumHarts>> asked_at_doorbell;

  // Walks asked before a completed request's doorbell and not answered at its completion
  uint64_t late_walks[kNumHarts] = {};

  // Trackers toward each cluster, from the REQs sent and the ACKs received
  struct Tracker {
    bool     held = false;
    uint16_t seq = 0;
    uint64_t sent = 0;
    uint64_t acked = 0;
  };
  Tracker trackers[kClusters][2];
  uint64_t hellos_sent[kClusters] = {};
  uint64_t hello_received[kClusters] = {};
  std::map<uint16_t, uint64_t> timed_out;

  // Remote-origin contexts: the complete REQs taken off the receive link that await their ACK,
  // oldest first, per cluster and tracker
  struct Held {
    uint16_t seq = 0;
    bool     waited = false;
    bool     before_hello = false;
  };
  std::deque<Held> contexts[kClusters][2];

  // REQ-channel message being received
  struct Incoming {
    bool     open = false;
    uint64_t head = 0;
    unsigned flits = 0;
  };
  Incoming incoming;

  // Oldest request of each port and the windows that have sent it back
  struct Waiting {
    uint64_t accept = kNever;
    int      sendbacks = 0;
    uint64_t window_end = 0;
    uint64_t deadline = kNever;
  };
  Waiting waiting[kNumHarts][2];

  void forget() {
    for (int hart = 0; hart < kNumHarts; ++hart) {
      walks_asked[hart] = walks_answered[hart] = late_walks[hart] = 0;
      waiting[hart][0] = waiting[hart][1] = Waiting{};
    }
    asked_at_doorbell.clear();
    for (int peer = 0; peer < kClusters; ++peer) {
      trackers[peer][0] = trackers[peer][1] = Tracker{};
      contexts[peer][0].clear();
      contexts[peer][1].clear();
      hellos_sent[peer] = hello_received[peer] = 0;
    }
    timed_out.clear();
    incoming = Incoming{};
  }
};

void World::plan_doorbell(int index) {
  Plan& plan = *plan_;
  std::array<uint64_t, kNumHarts> asked;
  std::copy(plan.walks_asked, plan.walks_asked + kNumHarts, asked.begin());
  plan.asked_at_doorbell[index] = asked;

  // Two requests of different initiators with overlapping targets wait for dispatch together
  const Shootdown& second = shootdowns[index];
  auto targets = [&](const Shootdown& shootdown, int hart) {
    return model::target_bit(shootdown.request.targets, model::SD_CLUSTER_HARTS * cluster + hart);
  };
  for (const Shootdown& first : shootdowns) {
    if (&first == &second || first.completed || first.payload_read || first.initiator == second.initiator) continue;
    bool overlap = false;
    for (int hart = 0; hart < kNumHarts; ++hart) overlap |= targets(first, hart) && targets(second, hart);
    if (overlap && (targets(first, first.initiator) || targets(second, second.initiator))) {
      cover("two_initiators_overlap_self");
    }
  }
}

void World::plan_completion(int index, const std::vector<uint8_t>& record) {
  Plan& plan = *plan_;
  const Shootdown& shootdown = shootdowns[index];
  const uint64_t now = env.cycle();
  if (record.size() >= 8 && record[6] != 0) plan.timed_out[shootdown.seq] = now;
  const auto asked = plan.asked_at_doorbell.find(index);

  for (int hart = 0; hart < kNumHarts; ++hart) {
    const unsigned target = model::SD_CLUSTER_HARTS * cluster + hart;
    if (!model::target_bit(shootdown.request.targets, target)) continue;
    if (shootdown.status_bytes.size() < 32 || model::status_of(shootdown.status_bytes.data(), target) != model::ST_DONE) {
      continue;
    }

    // A walk asked before the request whose result comes after the hart's acknowledgement
    if (asked != plan.asked_at_doorbell.end() && asked->second[hart] > plan.walks_answered[hart]) {
      plan.late_walks[hart] = std::max(plan.late_walks[hart], asked->second[hart] - plan.walks_answered[hart]);
    }

    // The window that applied this request opened after the doorbell, so a
    // request accepted before the doorbell and still unanswered was sent back
    for (int port = 0; port < 2; ++port) {
      const uint64_t oldest = env.core(hart, port).oldest_accept();
      if (oldest == kNever || oldest >= shootdown.doorbell_cycle) continue;
      Plan::Waiting& waiting = plan.waiting[hart][port];
      if (waiting.accept != oldest) waiting = Plan::Waiting{oldest, 0, 0, kNever};
      if (waiting.sendbacks > 0 && shootdown.doorbell_cycle <= waiting.window_end) continue;
      waiting.window_end = now;
      if (++waiting.sendbacks == 2) {
        cover("request_sent_back_twice");
        if (sendback_bound) waiting.deadline = now + sendback_bound();
      }
    }
  }
  if (asked != plan.asked_at_doorbell.end()) plan.asked_at_doorbell.erase(asked);
}

void World::plan_sample() {
  Plan& plan = *plan_;
  Vpt_top& dut = env.dut();
  const uint64_t now = env.cycle();
  if (env.in_reset()) {
    plan.forget();
    return;
  }
  if (env.reset_release_cycles() > 0) return;

  // Walks of each slice
  if (plan.walk_valid.found()) {
    const std::vector<uint32_t> asked_valid = plan.walk_valid.read();
    const std::vector<uint32_t> asked_ready = plan.walk_ready.read();
    const std::vector<uint32_t> answer_valid = plan.rsp_valid.read();
    for (int hart = 0; hart < kNumHarts; ++hart) {
      if (words_field(asked_valid, hart, 1) && words_field(asked_ready, hart, 1)) ++plan.walks_asked[hart];
      if (words_field(answer_valid, hart, 1)) {
        ++plan.walks_answered[hart];
        if (plan.late_walks[hart] > 0) {
          --plan.late_walks[hart];
          cover("fill_after_ack");
        }
      }
    }
  }

  // Send-back bound
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      Plan::Waiting& waiting = plan.waiting[hart][port];
      if (waiting.deadline == kNever) continue;
      if (env.core(hart, port).oldest_accept() != waiting.accept) {
        waiting = Plan::Waiting{};
      } else if (now > waiting.deadline) {
        env.fail(format("starvation: hart %d %s request accepted at %llu, sent back twice by cycle %llu, expected an "
                        "answer by cycle %llu, none seen",
                        hart, port == kItlb ? "ITLB" : "DTLB", (unsigned long long)waiting.accept,
                        (unsigned long long)waiting.window_end, (unsigned long long)waiting.deadline));
      }
    }
  }

  // Error log entries read out
  if (dut.apb_psel_i && dut.apb_penable_i && dut.apb_pready_o && !dut.apb_pwrite_i && dut.apb_paddr_i == kRegErrHi) {
    const unsigned kind = dut.apb_prdata_o >> 28;
    if (kind >= 1 && kind <= 9) cover(format("errlog_kind_%u", kind));
  }

  // Messages sent
  if (dut.xc_tx_valid_o && dut.xc_tx_head_o) {
    const uint64_t flit = dut.xc_tx_flit_o;
    const unsigned type = flit & 0xF;
    const int peer = flit >> 7 & 7;
    const int tracker = flit >> 10 & 1;
    const uint16_t seq = flit >> 11 & 0xFFFF;
    if (type >= kLinkReq && type <= kLinkHelloAck) cover(format("link_tx_%s", link_name(type)));
    if (env.options.verbose) env.note(format("link: sent head 0x%016llx", (unsigned long long)flit));
    if (type == kLinkHello && plan.hellos_sent[peer]++ > 0 && plan.hello_received[peer] > 0) {
      cover("link_hello_again");
    }
    if (type == kLinkReq) {
      // A tracker reused with no ACK since a HELLO, and its request timed out after that HELLO
      Plan::Tracker& held = plan.trackers[peer][tracker];
      if (held.held && held.seq != seq && held.acked < held.sent && plan.hello_received[peer] > held.sent) {
        const auto expired = plan.timed_out.find(held.seq);
        if (expired != plan.timed_out.end() && expired->second > plan.hello_received[peer]) {
          cover("link_tracker_freed_by_timeout");
        }
      }
      held.held = true;
      held.seq = seq;
      held.sent = now;
    }
    // An ACK answers the oldest REQ of its context. A HELLO_ACK follows the release of every context
    // that the peer's HELLO dropped or left without an ACK.
    if (type == kLinkAck) {
      std::deque<Plan::Held>& held = plan.contexts[peer][tracker];
      const auto answered =
          std::find_if(held.begin(), held.end(), [seq](const Plan::Held& req) { return req.seq == seq; });
      if (answered != held.end()) {
        if (answered->waited) cover("link_req_waits_context");
        held.erase(answered);
      }
    }
    if (type == kLinkHelloAck) {
      for (std::deque<Plan::Held>& held : plan.contexts[peer]) {
        held.erase(std::remove_if(held.begin(), held.end(), [](const Plan::Held& req) { return req.before_hello; }),
                   held.end());
      }
    }
  }

  // Messages received
  if (dut.xc_rx_valid_i) {
    const uint64_t flit = dut.xc_rx_flit_i;
    const unsigned type = flit & 0xF;
    const int peer = flit >> 4 & 7;
    const int vc = dut.xc_rx_vc_i & 1;
    const bool head = dut.xc_rx_head_i;
    const bool request_channel = type == kLinkReq || type == kLinkHello;
    if (env.options.verbose && head) env.note(format("link: took head 0x%016llx on VC %d", (unsigned long long)flit, vc));
    if (head && type >= kLinkReq && type <= kLinkHelloAck && request_channel == (vc == 0) &&
        (flit >> 7 & 7) == cluster) {
      cover(format("link_rx_%s", link_name(type)));
      if (type == kLinkHello) plan.hello_received[peer] = now;
      Plan::Tracker& held = plan.trackers[peer][flit >> 10 & 1];
      if (type == kLinkAck && held.held && held.seq == uint16_t(flit >> 11 & 0xFFFF)) held.acked = now;
    }
    if (vc == 0) plan_request_flit(flit, head, dut.xc_rx_tail_i);
  }
}

// A complete, well-formed REQ for the own cluster takes its context. One that arrives while an
// earlier REQ of its context still awaits the ACK must wait for it, and counts once its own ACK is sent.
void World::plan_request_flit(uint64_t flit, bool head, bool tail) {
  Plan& plan = *plan_;
  Plan::Incoming& incoming = plan.incoming;
  if (head) incoming = Plan::Incoming{true, flit, 0};
  if (!incoming.open) return;
  ++incoming.flits;
  if (!tail) return;
  incoming.open = false;

  const uint64_t first = incoming.head;
  const unsigned type = first & 0xF;
  const int source = first >> 4 & 7;
  const unsigned destination = first >> 7 & 7;
  if (destination != cluster || unsigned(source) == cluster) return;
  if (type == kLinkHello && incoming.flits == 1) {
    for (std::deque<Plan::Held>& held : plan.contexts[source]) {
      for (Plan::Held& req : held) req.before_hello = true;
    }
    return;
  }
  const unsigned actions = first >> 27 & 0xF;
  if (type != kLinkReq || actions < 1 || actions > 8 || incoming.flits != 1 + 2 * actions) return;
  std::deque<Plan::Held>& held = plan.contexts[source][first >> 10 & 1];
  held.push_back(Plan::Held{uint16_t(first >> 11 & 0xFFFF), !held.empty(), false});
}

// =============================================================================
// AXI observers
// =============================================================================

void World::on_read_done(const ReadEvent& event) {
  if (event.id < 8) return;
  for (Shootdown& shootdown : shootdowns) {
    if (!shootdown.completed && !shootdown.payload_read && shootdown.base == event.addr) {
      shootdown.payload_read = true;
      shootdown.last_payload_beat = event.last_beat_cycle;
      return;
    }
  }
  env.fail(format("payload read of 0x%llx matches no request", (unsigned long long)event.addr));
}

void World::on_write(const WriteEvent& event) {
  // An A/D update that landed is a table change, so a walk that read the PTE before it may still answer
  if (event.atop != 0) {
    uint64_t compare = 0;
    uint64_t swap = 0;
    std::memcpy(&compare, event.data.data(), 8);
    std::memcpy(&swap, event.data.data() + 8, 8);
    if (event.resp == kRespOkay && compare != swap && mem.read64(event.addr) == swap) {
      model->note_table_change({model::PteWrite{event.addr, compare, swap}});
    }
    return;
  }

  for (Shootdown& shootdown : shootdowns) {
    if (shootdown.completed) continue;
    if (event.addr == shootdown.base + model::SD_STATUS_OFFSET) {
      if (shootdown.status_written) env.fail(format("status vector of request %u written twice", shootdown.seq));
      if (event.beats != 2) env.fail("status vector write is not 2 beats");
      shootdown.status_written = true;
      shootdown.status_aw_cycle = event.aw_cycle;
      shootdown.status_resp = event.resp;
      shootdown.status_bytes = event.data;
      sd_writes_.push_back(-1);
      return;
    }
    if (event.addr == shootdown.base + model::SD_RECORD_OFFSET) {
      if (!shootdown.status_written) env.fail(format("completion record of request %u before its status vector",
                                                     shootdown.seq));
      if (event.beats != 1) env.fail("completion record write is not 1 beat");
      sd_writes_.push_back(static_cast<int>(&shootdown - shootdowns.data()));
      if (before_completion) before_completion(shootdown);
      const model::CheckResult result =
          model->note_completion(shootdown.model_id, shootdown.status_bytes.data(), event.data.data());
      shootdown.completed = true;
      shootdown.completion_aw_cycle = event.aw_cycle;
      shootdown.completion_cycle = env.cycle();
      shootdown.completion_resp = event.resp;
      plan_completion(static_cast<int>(&shootdown - shootdowns.data()), event.data);
      if (shadow) apply_to_shadow(shootdown);
      if (!result.ok) env.fail(format("request %u completion: %s", shootdown.seq, result.message.c_str()));
      return;
    }
  }
  sd_writes_.push_back(-1);
  env.fail(format("write to 0x%llx on ID %d matches no outstanding request", (unsigned long long)event.addr,
                  event.id));
}

}  // namespace tb
