// =============================================================================
// chip_env.cpp : eight-cluster clocking, reset and link fabric
// =============================================================================

#include "chip_env.h"

#include <algorithm>
#include <cstdio>
#include <limits>

#include "tb_apb.h"
#include "tb_axi.h"
#include "tb_bits.h"

namespace chip {

using tb::format;
using tb::get_bits;
using tb::set_bits;

namespace {

// Lane of one cluster in a tb_chip port, moved 64 bits at a time
template <typename Chip, typename Cluster>
void to_chip(Chip& chip_signal, int cluster, int width, const Cluster& cluster_signal) {
  for (int bit = 0; bit < width; bit += 64) {
    const int take = std::min(64, width - bit);
    set_bits(chip_signal, cluster * width + bit, take, get_bits(cluster_signal, bit, take));
  }
}

template <typename Chip, typename Cluster>
void from_chip(const Chip& chip_signal, int cluster, int width, Cluster& cluster_signal) {
  for (int bit = 0; bit < width; bit += 64) {
    const int take = std::min(64, width - bit);
    set_bits(cluster_signal, bit, take, get_bits(chip_signal, cluster * width + bit, take));
  }
}

}  // namespace

// =============================================================================
// Fabric: taking flits from the transmit links
// =============================================================================

Fabric::Fabric(ChipEnv& env) : env_(env) {
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int vc = 0; vc < kVcs; ++vc) {
      rx_credits_[cluster][vc] = kLinkCredits;
      tx_credits_[cluster][vc] = kLinkCredits;
      rx_owner_[cluster][vc] = -1;
    }
  }
}

bool Fabric::link_up(int cluster) const { return env_.live(cluster); }

bool Fabric::idle() const {
  for (int source = 0; source < kClusters; ++source) {
    for (int vc = 0; vc < kVcs; ++vc) {
      if (!ingress_[source][vc].empty()) return false;
      for (int dest = 0; dest < kClusters; ++dest) {
        if (!queue_[source][dest][vc].empty()) return false;
      }
    }
  }
  return true;
}

bool Fabric::credits_home() const {
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (!link_up(cluster) || hold[cluster]) continue;
    for (int vc = 0; vc < kVcs; ++vc) {
      if (rx_credits_[cluster][vc] != kLinkCredits) return false;
    }
  }
  return true;
}

void Fabric::inject(int dest, int vc, const std::vector<Flit>& flits) {
  const uint64_t id = next_message_++;
  for (Flit flit : flits) {
    flit.vc = vc;
    flit.source = dest;
    flit.dest = dest;
    flit.type = static_cast<int>(flits.front().data & 0xF);
    flit.message = id;
    flit.epoch = epoch_[dest];
    flit.dest_epoch = epoch_[dest];
    flit.ready = env_.cycle();
    queue_[dest][dest][vc].push_back(flit);
  }
}

std::string Fabric::describe() const {
  std::string text;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int vc = 0; vc < kVcs; ++vc) {
      size_t waiting = 0;
      for (int source = 0; source < kClusters; ++source) waiting += queue_[source][cluster][vc].size();
      if (waiting || rx_credits_[cluster][vc] != kLinkCredits || !ingress_[cluster][vc].empty()) {
        text += format(" cluster %d VC %d: %zu flits toward it, %d credits, owner %d, %zu in its ingress;", cluster,
                       vc, waiting, rx_credits_[cluster][vc], rx_owner_[cluster][vc], ingress_[cluster][vc].size());
      }
    }
  }
  return text.empty() ? " fabric empty" : text;
}

void Fabric::check_head(int source, const Flit& flit, Open& open) {
  const uint64_t data = flit.data;
  const int type = static_cast<int>(data & 0xF);
  const int from = static_cast<int>(data >> 4 & 7);
  const int dest = static_cast<int>(data >> 7 & 7);
  const std::string where = format("cluster %d head 0x%016llx: ", source, (unsigned long long)data);

  open.dest = dest;
  open.type = type;
  open.expected = 1;
  if (from != source) env_.fail_later(where + format("source field %d", from));
  if (dest == source) env_.fail_later(where + "addressed to its own cluster");

  uint64_t defined = 0x3FF;
  int vc = kVcReq;
  switch (type) {
    case kMsgReq: {
      const int actions = static_cast<int>(data >> 27 & 0xF);
      if (actions < 1 || actions > 8) env_.fail_later(where + format("action count %d", actions));
      open.expected = 1 + 2 * std::max(1, std::min(actions, 8));
      defined = (uint64_t{1} << 51) - 1;
      break;
    }
    case kMsgAck:
      defined = (uint64_t{1} << 59) - 1;
      vc = kVcAck;
      break;
    case kMsgHello: {
      defined = 0x7FFF;
      const int gen = static_cast<int>(data >> 11 & 0xF);
      if (gen != generation(source)) {
        env_.fail_later(where + format("HELLO of generation %d, %d expected", gen, generation(source)));
      }
      break;
    }
    case kMsgHelloAck: {
      defined = 0x7FFF;
      vc = kVcAck;
      const int gen = static_cast<int>(data >> 11 & 0xF);
      if (!(hello_seen_[source][dest] >> gen & 1)) {
        env_.fail_later(where + format("HELLO_ACK of generation %d, and no HELLO of it reached cluster %d", gen,
                                       source));
      }
      break;
    }
    default:
      env_.fail_later(where + format("message type %d", type));
  }
  if (flit.vc != vc) env_.fail_later(where + format("message type %d on VC %d", type, flit.vc));
  if (data & ~defined) env_.fail_later(where + "bits outside the head fields set");
  if (type == kMsgAck) {
    for (int hart = 0; hart < 16; ++hart) {
      if ((data >> (27 + 2 * hart) & 3) == 3) env_.fail_later(where + format("ACK status 3 for hart %d", hart));
    }
  }
}

void Fabric::take(int source, const Flit& taken) {
  Flit flit = taken;
  Open& open = tx_open_[source][flit.vc];
  const std::string where = format("cluster %d VC %d: ", source, flit.vc);

  if (flit.head) {
    if (open.active) env_.fail_later(where + "head flit inside a message");
    open = Open();
    open.active = true;
    open.id = next_message_++;
    check_head(source, flit, open);
    open.dest_epoch = epoch_[open.dest];
    Message message;
    message.id = open.id;
    message.type = open.type;
    message.source = source;
    message.dest = open.dest;
    message.vc = flit.vc;
    message.cycle = env_.cycle();
    message.flits.push_back(flit.data);
    sent.push_back(message);
  } else if (!open.active) {
    env_.fail_later(where + "flit outside a message");
    return;
  }

  ++open.count;
  if (flit.tail) {
    if (open.count != open.expected) {
      env_.fail_later(where + format("message of %d flits, %d expected", open.count, open.expected));
    }
    open.active = false;
  } else if (open.count >= open.expected) {
    env_.fail_later(where + format("no tail on flit %d of a %d-flit message", open.count, open.expected));
  }

  flit.source = source;
  flit.dest = open.dest;
  flit.type = open.type;
  flit.message = open.id;
  flit.dest_epoch = open.dest_epoch;
  flit.epoch = epoch_[source];
  flit.ready = env_.cycle() + env_.random(cfg.drain_min, cfg.drain_max);
  ingress_[source][flit.vc].push_back(flit);
  ++flits_taken;
}

void Fabric::sample() {
  Vtb_chip& top = env_.top();
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    const bool valid = get_bits(top.xc_tx_valid_o, cluster, 1);
    const uint64_t credits = get_bits(top.xc_rx_credit_o, 2 * cluster, 2);
    if (!link_up(cluster)) {
      if (valid && env_.cycle() > 0) env_.fail_later(format("cluster %d sent a flit in reset", cluster));
      continue;
    }

    // Credits returned by the receiver
    for (int vc = 0; vc < kVcs; ++vc) {
      if (!(credits >> vc & 1)) continue;
      if (++rx_credits_[cluster][vc] > kLinkCredits) {
        env_.fail_later(format("cluster %d returned a VC %d credit for no flit", cluster, vc));
        rx_credits_[cluster][vc] = kLinkCredits;
      }
    }

    if (!valid) continue;
    Flit flit;
    flit.vc = static_cast<int>(get_bits(top.xc_tx_vc_o, cluster, 1));
    flit.data = get_bits(top.xc_tx_flit_o, 64 * cluster, 64);
    flit.head = get_bits(top.xc_tx_head_o, cluster, 1);
    flit.tail = get_bits(top.xc_tx_tail_o, cluster, 1);
    if (tx_credits_[cluster][flit.vc] == 0) {
      env_.fail_later(format("cluster %d sent a flit on VC %d without a credit", cluster, flit.vc));
    } else {
      --tx_credits_[cluster][flit.vc];
    }
    if (env_.options.verbose) {
      env_.note(format("link %d tx vc %d head %d tail %d 0x%016llx", cluster, flit.vc, flit.head, flit.tail,
                       (unsigned long long)flit.data));
    }
    take(cluster, flit);
  }
}

// =============================================================================
// Fabric: moving and delivering
// =============================================================================

bool Fabric::doomed(const Flit& flit) {
  return !link_up(flit.dest) || flit.dest_epoch != epoch_[flit.dest] || dropped_ids_.count(flit.message);
}

void Fabric::drop(const Flit& flit) {
  if (dropped_ids_.insert(flit.message).second) {
    Message message;
    message.id = flit.message;
    message.type = flit.type;
    message.source = flit.source;
    message.dest = flit.dest;
    message.vc = flit.vc;
    message.cycle = env_.cycle();
    dropped.push_back(message);
    if (env_.options.verbose) {
      env_.note(format("link %d->%d vc %d message %llu type %d dropped", flit.source, flit.dest, flit.vc,
                       (unsigned long long)flit.message, flit.type));
    }
  }
}

void Fabric::move(int source, int vc) {
  Flit flit = ingress_[source][vc].front();
  ingress_[source][vc].pop_front();
  if (flit.epoch == epoch_[source] && link_up(source)) {
    tx_credit_[source] |= 1 << vc;
    ++tx_credits_[source][vc];
  }
  if (doomed(flit)) {
    drop(flit);
    return;
  }
  flit.ready = env_.cycle() + env_.random(cfg.transit_min, cfg.transit_max);
  queue_[source][flit.dest][vc].push_back(flit);
}

void Fabric::deliver(int dest, int source, int vc) {
  Flit flit = queue_[source][dest][vc].front();
  queue_[source][dest][vc].pop_front();
  --rx_credits_[dest][vc];
  rx_valid_[dest] = true;
  rx_flit_[dest] = flit;
  ++flits_delivered;

  Message& message = rx_message_[dest][vc];
  if (flit.head) {
    rx_owner_[dest][vc] = source;
    message = Message();
    message.id = flit.message;
    message.type = flit.type;
    message.source = source;
    message.dest = dest;
    message.vc = vc;
  }
  message.flits.push_back(flit.data);
  if (flit.head && flit.type == kMsgHello && flit.source != dest) {
    hello_seen_[dest][flit.source] |= 1u << (flit.data >> 11 & 0xF);
  }
  if (flit.tail || flit.cut) {
    rx_owner_[dest][vc] = -1;
    message.cycle = env_.cycle();
    message.delivered = true;
    delivered.push_back(message);
    if (env_.options.verbose) {
      env_.note(format("link %d->%d vc %d message type %d, %zu flits%s", source, dest, vc, message.type,
                       message.flits.size(), flit.cut ? ", cut" : ""));
    }
    if (on_deliver) on_deliver(message);
  }
}

void Fabric::drive() {
  Vtb_chip& top = env_.top();
  const uint64_t now = env_.cycle();

  // Ingress buffers drain in order, each returning its credit
  tx_credit_.fill(0);
  for (int source = 0; source < kClusters; ++source) {
    for (int vc = 0; vc < kVcs; ++vc) {
      if (hold_tx[source]) continue;
      if (!ingress_[source][vc].empty() && ingress_[source][vc].front().ready <= now) move(source, vc);
    }
  }

  // Receive links: a message holds its VC from head to tail
  rx_valid_.fill(false);
  for (int dest = 0; dest < kClusters; ++dest) {
    for (int source = 0; source < kClusters; ++source) {
      for (int vc = 0; vc < kVcs; ++vc) {
        auto& queue = queue_[source][dest][vc];
        while (!queue.empty() && dropped_ids_.count(queue.front().message)) queue.pop_front();
      }
    }
    if (!link_up(dest) || hold[dest] || !env_.chance(cfg.deliver_rate)) continue;

    std::vector<std::pair<int, int>> ready;
    for (int vc = 0; vc < kVcs; ++vc) {
      if (rx_credits_[dest][vc] == 0) continue;
      const int owner = rx_owner_[dest][vc];
      for (int source = 0; source < kClusters; ++source) {
        if ((owner >= 0 && source != owner) || (hold_pair[source] >> dest & 1)) continue;
        const auto& queue = queue_[source][dest][vc];
        if (queue.empty() || queue.front().ready > now) continue;
        if (owner < 0 && !queue.front().head) {
          env_.fail(format("fabric: flit of message %llu toward %d without its head",
                           (unsigned long long)queue.front().message, dest));
        }
        ready.emplace_back(source, vc);
      }
    }
    if (ready.empty()) continue;
    const auto pick = ready[env_.random(0, ready.size() - 1)];
    deliver(dest, pick.first, pick.second);
  }

  // Link inputs of the next cycle
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    const Flit& flit = rx_flit_[cluster];
    const bool valid = rx_valid_[cluster];
    set_bits(top.xc_rx_valid_i, cluster, 1, valid);
    set_bits(top.xc_rx_flit_i, 64 * cluster, 64, valid ? flit.data : 0);
    set_bits(top.xc_rx_vc_i, cluster, 1, valid && flit.vc);
    set_bits(top.xc_rx_head_i, cluster, 1, valid && flit.head);
    set_bits(top.xc_rx_tail_i, cluster, 1, valid && flit.tail);
    set_bits(top.xc_tx_credit_i, 2 * cluster, 2, tx_credit_[cluster]);
  }
}

// =============================================================================
// Fabric: port reset with its cluster
// =============================================================================

int Fabric::generation(int cluster) const { return static_cast<int>(env_.reset_count(cluster) & 0xF); }

void Fabric::cluster_reset(int cluster) {
  ++epoch_[cluster];
  hello_seen_[cluster].fill(0);
  for (int vc = 0; vc < kVcs; ++vc) {
    rx_credits_[cluster][vc] = kLinkCredits;
    tx_credits_[cluster][vc] = kLinkCredits;

    // A message cut short on the transmit side ends at its last flit taken
    Open& open = tx_open_[cluster][vc];
    if (open.active) {
      auto& ingress = ingress_[cluster][vc];
      auto& queue = queue_[cluster][open.dest][vc];
      if (!ingress.empty()) {
        ingress.back().cut = true;
      } else if (!queue.empty() && queue.back().message == open.id) {
        queue.back().cut = true;
      } else if (rx_owner_[open.dest][vc] == cluster && rx_message_[open.dest][vc].id == open.id) {
        rx_owner_[open.dest][vc] = -1;
      }
    }
    open = Open();

    // Everything toward the cluster is dropped
    for (int source = 0; source < kClusters; ++source) {
      for (const Flit& flit : queue_[source][cluster][vc]) drop(flit);
      queue_[source][cluster][vc].clear();
    }
    rx_owner_[cluster][vc] = -1;
    rx_message_[cluster][vc] = Message();
  }
}

// =============================================================================
// Environment
// =============================================================================

ChipEnv::ChipEnv(const ChipOptions& opts) : options(opts), rng_(opts.seed) {
  context_.reset(new VerilatedContext);
  context_->fatalOnError(false);
  context_->randReset(opts.zero_init ? 0 : 2);
  context_->randSeed(static_cast<int>(opts.seed & 0x7FFFFFFF));
  top_.reset(new Vtb_chip(context_.get(), "top"));

  for (int cluster = 0; cluster < kClusters; ++cluster) {
    tb::Options cluster_options;
    cluster_options.test = opts.test;
    cluster_options.seed = opts.seed * 1000003 + cluster;
    cluster_options.watchdog = std::numeric_limits<uint64_t>::max();
    cluster_options.verbose = opts.verbose;
    cluster_options.zero_init = opts.zero_init;
#ifdef TB_NATIVE
    cluster_options.native = true;
#endif
    clusters_.emplace_back(new tb::Env(cluster_options));
    clusters_.back()->dut().cluster_id_i = static_cast<CData>(cluster);
  }
  fabric_.reset(new Fabric(*this));

  // A falling edge on every reset so that the asynchronous reset takes effect at time 0
  top_->clk_i = 0;
  top_->rst_ni = 0xFF;
  top_->cold_rst_ni = 0xFF;
  top_->eval();
  context_->timeInc(1);
  top_->rst_ni = 0;
  top_->cold_rst_ni = 0;
  top_->eval();
}

ChipEnv::~ChipEnv() { top_->final(); }

bool ChipEnv::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

uint64_t ChipEnv::random(uint64_t lo, uint64_t hi) {
  if (hi <= lo) return lo;
  return std::uniform_int_distribution<uint64_t>(lo, hi)(rng_);
}

void ChipEnv::fail(const std::string& reason) {
  throw tb::TestFailure(format("cycle %llu: ", (unsigned long long)cycle_) + reason);
}

void ChipEnv::fail_later(const std::string& reason) {
  if (!deferred_.empty()) return;
  deferred_ = format("cycle %llu: ", (unsigned long long)cycle_) + reason;
  note("check failed, test continues: " + reason);
}

std::string ChipEnv::failure() const {
  if (!deferred_.empty()) return deferred_;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    const std::string& reason = clusters_[cluster]->deferred_failure();
    if (!reason.empty()) return format("cluster %d: ", cluster) + reason;
  }
  return "";
}

void ChipEnv::note(const std::string& text) {
  std::printf("[%llu] %s\n", (unsigned long long)cycle_, text.c_str());
}

// -----------------------------------------------------------------------------
// Port copies between the cluster views and tb_chip
// -----------------------------------------------------------------------------

void ChipEnv::copy_inputs(int cluster) {
  tb::Env& env = *clusters_[cluster];
  Vpt_top& view = env.dut();
  for (int hart = 0; hart < kHarts; ++hart) {
    const tb::HartCsr& value = env.csr[hart];
    tb::set_lane(view.hart_satp_i, hart, 64, value.satp);
    tb::set_lane(view.hart_vsatp_i, hart, 64, value.vsatp);
    tb::set_lane(view.hart_hgatp_i, hart, 64, value.hgatp);
    set_bits(view.hart_sum_i, hart, 1, value.sum);
    set_bits(view.hart_mxr_i, hart, 1, value.mxr);
    set_bits(view.hart_vsum_i, hart, 1, value.vsum);
    set_bits(view.hart_vmxr_i, hart, 1, value.vmxr);
    set_bits(view.hart_adue_i, hart, 1, value.adue);
    set_bits(view.hart_hadue_i, hart, 1, value.hadue);
  }
#define CHIP_COPY_IN(name, width) to_chip(top_->name, cluster, (width), view.name);
  CHIP_INPUTS(CHIP_COPY_IN)
#undef CHIP_COPY_IN
  set_bits(top_->rst_ni, cluster, 1, view.rst_ni);
  set_bits(top_->cold_rst_ni, cluster, 1, view.cold_rst_ni);
}

void ChipEnv::copy_outputs(int cluster) {
  Vpt_top& view = clusters_[cluster]->dut();
#define CHIP_COPY_OUT(name, width) from_chip(top_->name, cluster, (width), view.name);
  CHIP_OUTPUTS(CHIP_COPY_OUT)
#undef CHIP_COPY_OUT
}

// -----------------------------------------------------------------------------
// One clock
// -----------------------------------------------------------------------------

// Every cluster samples before the shared edge and drives after it. A
// cluster's drive lands in its view, which reaches tb_chip only at the start
// of the next cycle, so the edge sees the inputs that were sampled.
void ChipEnv::step() {
  for (int cluster = 0; cluster < kClusters; ++cluster) copy_inputs(cluster);
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);

  for (int cluster = 0; cluster < kClusters; ++cluster) copy_outputs(cluster);
  fabric_->sample();
  for (auto& env : clusters_) env->step();

  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  if (context_->gotError()) fail("RTL assertion failed (see the simulator message above)");

  fabric_->drive();
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    if (release_at_[cluster] > 0 && --release_at_[cluster] == 0) clusters_[cluster]->assert_reset(false);
  }
  for (auto& monitor : monitors) monitor();
  if (cycle_ > options.watchdog) {
    fail(format("watchdog: %llu cycles, fabric:", (unsigned long long)options.watchdog) + fabric_->describe());
  }
}

void ChipEnv::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void ChipEnv::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= limit) {
      fail(format("%s did not happen within %llu cycles", what.c_str(), (unsigned long long)limit));
    }
    step();
  }
}

void ChipEnv::reset_cluster(int cluster, int cycles) {
  clusters_[cluster]->assert_reset(true);
  release_at_[cluster] = cycles;
  ++reset_count_[cluster];
  reset_cycle_[cluster] = cycle_;
  fabric_->cluster_reset(cluster);
  for (auto& hook : on_reset) hook(cluster);
}

void ChipEnv::reset_all(int cycles) {
  for (int cluster = 0; cluster < kClusters; ++cluster) reset_cluster(cluster, cycles);
  run_until([this] {
    for (int cluster = 0; cluster < kClusters; ++cluster) {
      if (!live(cluster)) return false;
    }
    return true;
  }, cycles + 8, "reset release");
}

void ChipEnv::finish() {
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    for (int hart = 0; hart < kHarts; ++hart) {
      clusters_[cluster]->core(hart, tb::kItlb).source = nullptr;
      clusters_[cluster]->core(hart, tb::kDtlb).source = nullptr;
    }
  }
  run_until([this] {
    for (auto& env : clusters_) {
      if (!env->in_reset() && !env->all_cores_idle()) return false;
    }
    return true;
  }, 40000, "answer to every accepted request");
  for (auto& check : final_checks) check();

  // Held links keep their flits; every other one drains and returns its credits
  run_until([this] {
    for (int cluster = 0; cluster < kClusters; ++cluster) {
      if (fabric_->hold[cluster] || fabric_->hold_tx[cluster] || fabric_->hold_pair[cluster]) return true;
    }
    return fabric_->idle() && fabric_->credits_home();
  }, 4000, "return of every link credit");
}

}  // namespace chip
