// =============================================================================
// chip_world.cpp : shared memory, translation checks and shootdown requests
// =============================================================================

#include "chip_world.h"

#include <algorithm>

#include "tb_bits.h"

namespace chip {

using tb::format;

namespace {

constexpr int kSdWriteId = 8;

model::XlateRsp to_model(const tb::XlateRsp& rsp) {
  model::XlateRsp out;
  out.fault = rsp.fault;
  out.paddr = rsp.pa;
  out.cause = static_cast<uint8_t>(rsp.cause);
  out.tval = rsp.tval;
  out.tval2 = rsp.tval2;
  out.implicit = rsp.implicit;
  return out;
}

}  // namespace

// =============================================================================
// Setup
// =============================================================================

ChipWorld& ChipWorld::create(ChipEnv& env) {
  auto world = std::make_shared<ChipWorld>(env);
  env.attachment = world;
  return *world;
}

ChipWorld::ChipWorld(ChipEnv& environment) : env(environment), builder(mem, kTablePool, kTablePoolSize) {
  next_seq_.fill(1);
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    tb::Env& node = env.cluster(cluster);
    node.axi().memory = &mem;
    node.axi().cfg.latency_min = 20;
    node.axi().cfg.latency_max = 60;
    node.axi().cfg.ar_ready = 0.8;
    node.axi().cfg.aw_ready = 0.8;
    node.axi().cfg.w_ready = 0.8;
    node.axi().cfg.r_gap = 0.1;
    node.axi().cfg.b_gap = 0.1;
    node.axi().on_write = [this, cluster](const tb::WriteEvent& event) { on_write(cluster, event); };
    node.check = [this, cluster](const tb::Accepted& record, const tb::XlateRsp& rsp, uint64_t) {
      const std::string problem = check(cluster, record, rsp);
      if (problem.empty()) return problem;
      return format("cluster %d, V=%d: ", cluster, int(record.req.virt)) + problem;
    };
  }
  env.on_reset.push_back([this](int cluster) { on_reset(cluster); });
  env.final_checks.push_back([this] { wait_all(60000); });
  env.fabric().on_deliver = [this](const Message& message) { check_req(message); };
  model.reset(new model::PtModel(mem, kBuild, kHarts, 0));
}

void ChipWorld::start(int count) {
  env.reset_all();

  for (int cluster = 0; cluster < kClusters; ++cluster) {
    const tb::ApbResult id = apb_read(cluster, kRegId);
    const tb::ApbResult info = apb_read(cluster, kRegBuild);
    if (id.error || id.data != kIdValue) env.fail(format("cluster %d ID reads 0x%08x", cluster, id.data));
    const bool hyp = kBuild == model::Build::Hyp;
    const uint32_t modes = hyp ? kBuildSv57 | kBuildSv57x4 : kBuildSv57;
    const uint32_t expected = uint32_t(hyp) | modes | uint32_t(kHarts) << 8 | uint32_t(cluster) << 16 |
                              kBuildRelease << 24;
    if (info.error || info.data != expected) {
      env.fail(format("cluster %d BUILD reads 0x%08x, expected 0x%08x", cluster, info.data, expected));
    }
    model->hyp_sv57 = hyp && (info.data & kBuildSv57x4) != 0;
  }

  space = builder.new_space(model::Mode::Sv39);
  for (int page = 0; page < count; ++page) {
    static_pages.push_back(kStaticVa + (uint64_t(page) << 12));
    builder.map(space, static_pages.back(), kStaticPa + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX);
  }
  builder.take_journal();
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) env.cluster(cluster).csr[hart].satp = builder.satp(space, asid);
  }
}

// Static guest pages map one to one onto guest physical pages and frames. The
// pool of guest physical pages for remaps lies in one 2 MiB page, so that its
// G-stage tables exist from the start and a remap writes leaf PTEs only.
void ChipWorld::start_guest(int count) {
  if (kBuild != model::Build::Hyp) env.fail("guest space in the NATIVE build");
  g_space = builder.new_space(model::Mode::Sv39x4);
  vs_space = builder.new_space(model::Mode::Sv39, g_space, kGuestTableGpa);
  for (int page = 0; page < count; ++page) {
    const uint64_t gpa = kGuestStaticGpa + (uint64_t(page) << 12);
    guest_static_pages.push_back(kGuestStaticVa + (uint64_t(page) << 12));
    builder.map(g_space, gpa, kGuestStaticPa + (uint64_t(page) << 12), 0, model::PTE_LEAF_RWX | model::PTE_U);
    builder.map(vs_space, guest_static_pages.back(), gpa, 0, model::PTE_LEAF_RWX);
  }
  builder.map(g_space, kGuestGpaPool, next_frame_, 0, model::PTE_LEAF_RWX | model::PTE_U);
  next_frame_ += 0x1000;
  builder.unmap(g_space, kGuestGpaPool, 0);
  builder.take_journal();

  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) {
      env.cluster(cluster).csr[hart].vsatp = builder.satp(vs_space, guest_asid);
      env.cluster(cluster).csr[hart].hgatp = builder.hgatp(g_space, vmid);
    }
  }
  guest = true;
}

// =============================================================================
// Pages
// =============================================================================

uint64_t ChipWorld::track(int index) {
  const uint64_t page = kTrackedVa + (uint64_t(index) << 12);
  builder.map(space, page, next_frame_, 0, model::PTE_LEAF_RWX);
  builder.take_journal();
  tracked[page] = {next_frame_};
  next_frame_ += 0x1000;
  return page;
}

uint64_t ChipWorld::track_guest(int index) {
  if (!guest) env.fail("guest page tracked before the guest space");
  if (next_gpa_ >= kGuestGpaSlots) env.fail("guest physical pool used up");
  const uint64_t key = (kGuestTrackedVa + (uint64_t(index) << 12)) | kGuestKey;
  const uint64_t gpa = kGuestGpaPool + (uint64_t(next_gpa_++) << 12);
  builder.map(g_space, gpa, next_frame_, 0, model::PTE_LEAF_RWX | model::PTE_U);
  builder.map(vs_space, page_va(key), gpa, 0, model::PTE_LEAF_RWX);
  builder.take_journal();
  tracked[key] = {next_frame_};
  guest_gpa[key] = gpa;
  next_frame_ += 0x1000;
  return key;
}

int ChipWorld::remap(uint64_t page) {
  if (!is_guest(page)) {
    builder.map(space, page, next_frame_, 0, model::PTE_LEAF_RWX);
  } else if (env.chance(0.5) && next_gpa_ < kGuestGpaSlots) {
    // VS-stage leaf to a fresh guest physical page; its G-stage leaf is written first
    const uint64_t gpa = kGuestGpaPool + (uint64_t(next_gpa_++) << 12);
    builder.map(g_space, gpa, next_frame_, 0, model::PTE_LEAF_RWX | model::PTE_U);
    builder.map(vs_space, page_va(page), gpa, 0, model::PTE_LEAF_RWX);
    guest_gpa[page] = gpa;
  } else {
    builder.map(g_space, guest_gpa.at(page), next_frame_, 0, model::PTE_LEAF_RWX | model::PTE_U);
  }
  builder.take_journal();
  tracked.at(page).push_back(next_frame_);
  next_frame_ += 0x1000;
  return generation(page);
}

int ChipWorld::floor_of(int cluster, int hart, uint64_t page, uint64_t accept_cycle) const {
  int floor = 0;
  for (const Floor& entry : floors_) {
    if (entry.cycle < accept_cycle && entry.cluster == cluster && entry.hart == hart && entry.page == page) {
      floor = std::max(floor, entry.gen);
    }
  }
  return floor;
}

// A completed request covers its own pages on every hart that was done or
// skipped, and also the pages of every earlier request from the same cluster
// that reached that hart, because one origin's requests are applied in order
void ChipWorld::apply_floors(const Request& request) {
  for (int target = 0; target < int(model::SD_TARGETS); ++target) {
    const int status = request.status_of(target);
    if (status != model::ST_DONE && status != model::ST_SKIPPED) continue;
    const int cluster = target / 16;
    const int hart = target % 16;
    for (const Request& earlier : requests) {
      if (earlier.cluster != request.cluster || earlier.epoch != request.epoch || !earlier.accepted ||
          earlier.order > request.order || !model::target_bit(earlier.targets, target)) {
        continue;
      }
      if (earlier.complete && earlier.status_of(target) == model::ST_TIMEOUT) continue;
      for (const auto& entry : earlier.pages) {
        floors_.push_back(Floor{env.cycle(), cluster, hart, entry.first, entry.second});
      }
    }
  }
}

// A cluster leaves reset with empty TLBs, so only the current frames remain.
// Its cores drop the requests they had queued.
void ChipWorld::on_reset(int cluster) {
  for (int hart = 0; hart < kHarts; ++hart) {
    env.cluster(cluster).core(hart, tb::kItlb).clear_queue();
    env.cluster(cluster).core(hart, tb::kDtlb).clear_queue();
  }
  for (const auto& entry : tracked) {
    for (int hart = 0; hart < kHarts; ++hart) {
      floors_.push_back(Floor{env.cycle(), cluster, hart, entry.first, generation(entry.first)});
    }
  }
  for (Request& request : requests) {
    if (request.cluster == cluster && !request.complete) request.abandoned = true;
  }
  next_seq_[cluster] = 1;
  next_order_[cluster] = 0;
}

// =============================================================================
// Translation checks
// =============================================================================

std::string ChipWorld::check(int cluster, const tb::Accepted& record, const tb::XlateRsp& rsp) {
  ++responses_checked;
  const uint64_t page = (record.req.va & ~uint64_t(0xFFF)) | (record.req.virt ? kGuestKey : 0);
  const auto found = tracked.find(page);
  guest_checked += record.req.virt;
  guest_tracked_checked += record.req.virt && found != tracked.end();
  if (found == tracked.end()) {
    model::HartCtx ctx;
    ctx.satp = record.csr.satp;
    ctx.vsatp = record.csr.vsatp;
    ctx.hgatp = record.csr.hgatp;
    ctx.sum = record.csr.sum;
    ctx.mxr = record.csr.mxr;
    ctx.vsum = record.csr.vsum;
    ctx.vmxr = record.csr.vmxr;
    ctx.adue = record.csr.adue;
    ctx.hadue = record.csr.hadue;
    model::XlateReq req;
    req.tag = static_cast<uint8_t>(record.tag);
    req.vaddr = record.req.va;
    req.access = static_cast<model::Access>(record.req.access);
    req.priv_u = record.req.priv_u;
    req.virt = record.req.virt;
    req.hlvx = record.req.hlvx;
    const model::XlateRsp expected = model->walk(ctx, req).rsp;
    if (model::same_answer(expected, to_model(rsp))) return "";
    return "expected " + model::to_string(expected) + ", seen " + model::to_string(to_model(rsp));
  }

  ++probes_answered;
  if (rsp.fault) return format("fault, cause %d, on a mapped page", rsp.cause);
  if ((rsp.pa & 0xFFF) != (record.req.va & 0xFFF)) return format("page offset of 0x%llx", (unsigned long long)rsp.pa);
  const std::vector<uint64_t>& frames = found->second;
  int gen = -1;
  for (int index = static_cast<int>(frames.size()) - 1; index >= 0; --index) {
    if (frames[index] == (rsp.pa & ~uint64_t(0xFFF))) {
      gen = index;
      break;
    }
  }
  if (gen < 0) return format("frame 0x%llx was never mapped at this page", (unsigned long long)rsp.pa);
  const int floor = floor_of(cluster, record.hart, page, record.accept_cycle);
  if (gen < floor) {
    return format("frame 0x%llx of generation %d, after a completion that covered it (generation %d and later)",
                  (unsigned long long)rsp.pa, gen, floor);
  }
  return "";
}

void ChipWorld::start_traffic(double rate, uint32_t clusters) {
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (!(clusters >> cluster & 1)) continue;
    for (int hart = 0; hart < kHarts; ++hart) {
      for (int port = 0; port < 2; ++port) {
        tb::CorePort& core = env.cluster(cluster).core(hart, port);
        core.rate = rate;
        core.source = [this, port](tb::XlateReq& req) {
          const bool virt = guest && env.chance(0.5);
          const std::vector<uint64_t>& pages = virt ? guest_static_pages : static_pages;
          req.va = pages[env.random(0, pages.size() - 1)] + (env.random(0, 511) << 3);
          req.virt = virt;
          if (!traffic_tracked.empty() && env.chance(0.25)) {
            const uint64_t key = traffic_tracked[env.random(0, traffic_tracked.size() - 1)];
            req.va = page_va(key) + (env.random(0, 511) << 3);
            req.virt = is_guest(key);
          }
          req.access = port == tb::kItlb ? tb::kFetch : (env.chance(0.3) ? tb::kStore : tb::kLoad);
          return true;
        };
      }
    }
  }
}

void ChipWorld::stop_traffic(uint32_t clusters) {
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (!(clusters >> cluster & 1)) continue;
    for (int hart = 0; hart < kHarts; ++hart) {
      for (int port = 0; port < 2; ++port) {
        tb::CorePort& core = env.cluster(cluster).core(hart, port);
        core.source = nullptr;
        core.rate = 1.0;
      }
    }
  }
}

void ChipWorld::probe(int cluster, int hart, uint64_t va) {
  tb::XlateReq req;
  req.va = page_va(va) + 0x80;
  req.virt = is_guest(va);
  req.access = tb::kLoad;
  env.cluster(cluster).core(hart, tb::kDtlb).push(req);
}

void ChipWorld::probe_targets(const Request& request) {
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (!env.live(cluster)) continue;
    for (int hart = 0; hart < kHarts; ++hart) {
      if (!model::target_bit(request.targets, target_of(cluster, hart))) continue;
      for (const auto& entry : tracked) probe(cluster, hart, entry.first);
    }
  }
}

void ChipWorld::drain(uint64_t limit) {
  stop_traffic();
  env.run_until([this] {
    for (int cluster = 0; cluster < kClusters; ++cluster) {
      tb::Env& node = env.cluster(cluster);
      if (node.in_reset()) continue;
      for (int hart = 0; hart < kHarts; ++hart) {
        if (!node.core(hart, tb::kItlb).idle() || !node.core(hart, tb::kDtlb).idle()) return false;
      }
    }
    return true;
  }, limit, "answer to every translation");
}

// =============================================================================
// Registers
// =============================================================================

tb::ApbResult ChipWorld::apb_read(int cluster, uint32_t addr) {
  tb::ApbResult result;
  bool done = false;
  env.cluster(cluster).apb().post(false, addr, 0, [&](const tb::ApbResult& value) {
    result = value;
    done = true;
  });
  env.run_until([&] { return done; }, 2000, format("APB read of cluster %d", cluster));
  return result;
}

tb::ApbResult ChipWorld::apb_write(int cluster, uint32_t addr, uint32_t data) {
  tb::ApbResult result;
  bool done = false;
  env.cluster(cluster).apb().post(true, addr, data, [&](const tb::ApbResult& value) {
    result = value;
    done = true;
  });
  env.run_until([&] { return done; }, 2000, format("APB write of cluster %d", cluster));
  return result;
}

std::vector<uint64_t> ChipWorld::read_errlog(int cluster) {
  std::vector<uint64_t> entries;
  const uint32_t count = apb_read(cluster, kRegErrStatus).data & 0x1F;
  for (uint32_t entry = 0; entry < count; ++entry) {
    const uint64_t low = apb_read(cluster, kRegErrLo).data;
    const uint64_t high = apb_read(cluster, kRegErrHi).data;
    entries.push_back(high << 32 | low);
  }
  return entries;
}

void ChipWorld::set_timeout(uint32_t cycles) {
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (apb_write(cluster, kRegSdTimeout, cycles).error) env.fail(format("cluster %d SD_TIMEOUT refused", cluster));
  }
}

bool ChipWorld::links_up(int cluster) const {
  uint32_t hello = 0;
  uint32_t answer = 0;
  for (const Message& message : env.fabric().delivered) {
    if (message.cycle < env.reset_cycle(cluster)) continue;
    if (message.type == kMsgHello && message.source == cluster) hello |= 1u << message.dest;
    if (message.type == kMsgHelloAck && message.dest == cluster &&
        int(message.flits[0] >> 11 & 0xF) == env.fabric().generation(cluster)) {
      answer |= 1u << message.source;
    }
  }
  const uint32_t peers = 0xFF & ~(1u << cluster);
  return hello == peers && answer == peers;
}

void ChipWorld::wait_links(uint32_t clusters, uint64_t limit) {
  env.run_until([&] {
    for (int cluster = 0; cluster < kClusters; ++cluster) {
      if ((clusters >> cluster & 1) && !links_up(cluster)) return false;
    }
    return true;
  }, limit, "HELLO and HELLO_ACK between every pair of clusters");
}

// =============================================================================
// Shootdown requests
// =============================================================================

model::Action ChipWorld::addr_action(uint64_t va, unsigned pages) {
  model::Action action;
  action.kind = static_cast<uint8_t>(model::SdKind::Addr);
  action.pages = static_cast<uint16_t>(pages);
  action.address = va;
  return action;
}

bool ChipWorld::covers(const model::Action& requested, uint64_t page) const {
  const model::Action action = model::executed_action(requested, kBuild);
  if (is_guest(page)) {
    const uint64_t vpn = page_va(page) >> 12;
    const uint64_t gpn = gpa_of(page) >> 12;
    const uint64_t first = (action.address >> 12) & ((uint64_t{1} << 38) - 1);
    const bool own_vm = action.vmid == vmid;
    switch (static_cast<model::SdKind>(action.kind)) {
      case model::SdKind::Addr:
        return action.scope_vs && own_vm && (!action.use_asid || action.asid == guest_asid) && vpn >= first &&
               vpn < first + action.pages;
      case model::SdKind::Asid:
        return action.scope_vs && own_vm && action.asid == guest_asid;
      case model::SdKind::Gpa:
        return (action.every || own_vm) && gpn >= first && gpn < first + action.pages;
      case model::SdKind::Vmid:
        return own_vm;
      case model::SdKind::All:
        return action.every || (action.scope_vs && own_vm);
      default:
        return false;
    }
  }
  switch (static_cast<model::SdKind>(action.kind)) {
    case model::SdKind::Addr: {
      const uint64_t first = action.address >> 12;
      const uint64_t vpn = page >> 12;
      return !action.scope_vs && (!action.use_asid || action.asid == asid) && vpn >= first &&
             vpn < first + action.pages;
    }
    case model::SdKind::Asid:
      return !action.scope_vs && action.asid == asid;
    case model::SdKind::All:
      return action.every || !action.scope_vs;
    default:
      return false;
  }
}

model::TargetMask ChipWorld::every_hart(uint32_t clusters) const {
  model::TargetMask mask{};
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (!(clusters >> cluster & 1)) continue;
    for (int hart = 0; hart < kHarts; ++hart) model::set_target(mask, target_of(cluster, hart));
  }
  return mask;
}

int ChipWorld::ring(int cluster, int hart, const model::TargetMask& targets,
                    const std::vector<model::Action>& actions, const std::map<uint64_t, int>& pages) {
  Request request;
  request.cluster = cluster;
  request.hart = hart;
  request.base = next_payload_;
  request.epoch = env.reset_count(cluster);
  request.targets = targets;
  request.actions = actions;
  request.pages = pages;
  for (const model::Action& action : actions) request.malformed |= model::action_malformed(action, kBuild);
  next_payload_ += 0x100;

  // Every target is expected done: harts are online and remote clusters answer.
  // A hart number that a remote cluster lacks is answered as not targeted.
  for (int target = 0; target < int(model::SD_TARGETS); ++target) {
    const bool hit = model::target_bit(targets, target) && target % 16 < kHarts;
    request.allowed[target] = status_bit(hit ? model::ST_DONE : model::ST_NONE);
  }

  model::write_payload(mem, request.base, actions);
  for (uint64_t offset = model::SD_STATUS_OFFSET; offset < model::SD_RECORD_OFFSET + 16; offset += 8) {
    mem.write64(request.base + offset, 0);
  }

  const int index = static_cast<int>(requests.size());
  requests.push_back(request);
  tb::ApbDriver& apb = env.cluster(cluster).apb();
  apb.post(true, cmd_reg(hart, kCmdPayloadLo), static_cast<uint32_t>(request.base & 0xFFFFFF00));
  apb.post(true, cmd_reg(hart, kCmdPayloadHi), static_cast<uint32_t>(request.base >> 32));
  for (int word = 0; word < 4; ++word) {
    const uint64_t bits = targets[word / 2] >> (32 * (word % 2));
    apb.post(true, cmd_reg(hart, kCmdTarget0 + 4 * word), static_cast<uint32_t>(bits));
  }
  apb.post(true, cmd_reg(hart, kCmdDoorbell), static_cast<uint32_t>(actions.size()),
           [this, index](const tb::ApbResult& result) {
             Request& entry = requests[index];
             entry.answered = true;
             entry.doorbell_cycle = result.cycle;
             if (result.error) return;
             entry.accepted = true;
             entry.seq = next_seq_[entry.cluster];
             entry.order = next_order_[entry.cluster]++;
             next_seq_[entry.cluster] = next_seq_[entry.cluster] == 0xFFFF ? 1 : next_seq_[entry.cluster] + 1;
           });
  return index;
}

void ChipWorld::wait_doorbell(int index, uint64_t limit) {
  env.run_until([&] { return requests[index].answered; }, limit, format("doorbell of request %d", index));
  if (!requests[index].accepted) env.fail(format("doorbell of request %d refused", index));
}

void ChipWorld::wait_complete(int index, uint64_t limit) {
  wait_doorbell(index);
  env.run_until([&] { return requests[index].complete; }, limit, format("completion of request %d", index));
}

void ChipWorld::wait_all(uint64_t limit) {
  const uint64_t start = env.cycle();
  while (outstanding()) {
    if (env.cycle() - start < limit) {
      env.step();
      continue;
    }
    std::string waiting;
    for (const Request& request : requests) {
      if (request.abandoned || (request.answered && (!request.accepted || request.complete))) continue;
      waiting += format(" cluster %d hart %d seq %d (doorbell at %llu%s);", request.cluster, request.hart,
                        request.seq, (unsigned long long)request.doorbell_cycle,
                        request.status_seen ? ", status vector written" : "");
    }
    env.fail(format("requests not complete after %llu cycles:", (unsigned long long)limit) + waiting +
             " fabric:" + env.fabric().describe());
  }
}

bool ChipWorld::outstanding() const {
  for (const Request& request : requests) {
    if (request.abandoned) continue;
    if (!request.answered || (request.accepted && !request.complete)) return true;
  }
  return false;
}

// Status vector and completion record, matched to their request by address
void ChipWorld::on_write(int cluster, const tb::WriteEvent& event) {
  if (event.atop != 0) return;
  if (event.id != kSdWriteId) env.fail(format("cluster %d write on ID %d", cluster, event.id));

  Request* match = nullptr;
  bool record = false;
  for (Request& request : requests) {
    if (request.cluster != cluster || !request.accepted || request.complete || request.abandoned) continue;
    if (event.addr == request.base + model::SD_STATUS_OFFSET) {
      match = &request;
    } else if (event.addr == request.base + model::SD_RECORD_OFFSET) {
      match = &request;
      record = true;
    }
  }
  if (!match) {
    env.fail(format("cluster %d wrote 0x%llx, which belongs to no outstanding request", cluster,
                    (unsigned long long)event.addr));
  }
  Request& request = *match;

  if (!record) {
    if (request.status_seen) env.fail(format("cluster %d seq %d status vector written twice", cluster, request.seq));
    if (event.data.size() != 32) env.fail(format("cluster %d status vector of %zu bytes", cluster, event.data.size()));
    std::copy(event.data.begin(), event.data.end(), request.status);
    request.status_seen = true;
    return;
  }

  if (!request.status_seen) env.fail(format("cluster %d seq %d record before its status vector", cluster, request.seq));
  if (event.data.size() != 16) env.fail(format("cluster %d record of %zu bytes", cluster, event.data.size()));
  std::copy(event.data.begin(), event.data.end(), request.record);
  request.complete = true;
  request.complete_cycle = env.cycle();

  model::SdExpect expected;
  expected.seq = request.seq;
  expected.allowed = request.allowed;
  expected.malformed = request.malformed;
  const model::CheckResult result = model::check_completion(expected, request.status, request.record);
  if (env.options.verbose) {
    env.note(format("cluster %d hart %d seq %d complete after %llu cycles", cluster, request.hart, request.seq,
                    (unsigned long long)request.latency()));
  }
  if (!result.ok) {
    env.fail_later(format("cluster %d hart %d seq %d completion: ", cluster, request.hart, request.seq) +
                   result.message);
  }
  apply_floors(request);
  if (request.on_complete) request.on_complete(request);
}

// =============================================================================
// REQ messages against their requests
// =============================================================================

namespace {

// The fields that the kind uses, as the payload format gives them
bool same_action(const model::Action& sent, const model::Action& expected) {
  if (sent.kind != expected.kind) return false;
  switch (static_cast<model::SdKind>(expected.kind)) {
    case model::SdKind::Addr:
      return sent.scope_vs == expected.scope_vs && sent.use_asid == expected.use_asid &&
             sent.pages == expected.pages && sent.address >> 12 == expected.address >> 12 &&
             (!expected.use_asid || sent.asid == expected.asid) && (!expected.scope_vs || sent.vmid == expected.vmid);
    case model::SdKind::Asid:
      return sent.scope_vs == expected.scope_vs && sent.asid == expected.asid &&
             (!expected.scope_vs || sent.vmid == expected.vmid);
    case model::SdKind::Gpa:
      return sent.every == expected.every && sent.pages == expected.pages &&
             sent.address >> 12 == expected.address >> 12 && (expected.every || sent.vmid == expected.vmid);
    case model::SdKind::Vmid:
      return sent.vmid == expected.vmid;
    default:
      return sent.every == expected.every &&
             (expected.every || (sent.scope_vs == expected.scope_vs && (!expected.scope_vs || sent.vmid == expected.vmid)));
  }
}

}  // namespace

// A REQ carries the sequence number, initiating hart, targets of its
// destination and executed actions of a request of its source. A source that
// was reset can have two requests of one number, so any of them may match.
void ChipWorld::check_req(const Message& message) {
  if (message.type != kMsgReq || message.source == message.dest || message.flits.empty()) return;
  const uint64_t head = message.flits[0];
  const int count = static_cast<int>(head >> 27 & 0xF);
  if (int(message.flits.size()) != 1 + 2 * count) return;
  const uint16_t seq = static_cast<uint16_t>(head >> 11 & 0xFFFF);
  const int hart = static_cast<int>(head >> 31 & 0xF);
  const uint32_t harts = static_cast<uint32_t>(head >> 35 & 0xFFFF);

  std::string mismatch;
  bool any = false;
  for (const Request& request : requests) {
    if (request.cluster != message.source || !request.accepted || request.seq != seq) continue;
    any = true;
    const uint32_t wanted = static_cast<uint32_t>(request.targets[message.dest / 4] >> (16 * (message.dest % 4)) & 0xFFFF);
    if (int(request.actions.size()) != count || request.hart != hart || wanted != harts) {
      mismatch = format("head 0x%016llx, request of hart %d with %zu actions to harts 0x%04x",
                        (unsigned long long)head, request.hart, request.actions.size(), wanted);
      continue;
    }
    int bad = -1;
    for (int index = 0; index < count && bad < 0; ++index) {
      uint8_t bytes[16];
      for (int byte = 0; byte < 16; ++byte) bytes[byte] = message.flits[1 + 2 * index + byte / 8] >> (8 * (byte % 8)) & 0xFF;
      if (!same_action(model::decode_action(bytes), model::executed_action(request.actions[index], kBuild))) bad = index;
    }
    if (bad < 0) {
      ++reqs_checked;
      return;
    }
    mismatch = format("action %d is 0x%016llx 0x%016llx, kind %d expected", bad,
                      (unsigned long long)message.flits[1 + 2 * bad], (unsigned long long)message.flits[2 + 2 * bad],
                      model::executed_action(request.actions[bad], kBuild).kind);
  }
  if (!any) mismatch = "no request of that number";
  env.fail_later(format("REQ from cluster %d to %d seq %d: ", message.source, message.dest, seq) + mismatch);
}

}  // namespace chip
