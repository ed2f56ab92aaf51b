// =============================================================================
// tb_env.cpp : clocking, reset, behavioral cores
// =============================================================================

#include "tb_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "tb_apb.h"
#include "tb_axi.h"
#include "tb_bits.h"

namespace tb {

std::string format(const char* fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof(buffer), fmt, args);
  va_end(args);
  return buffer;
}

// =============================================================================
// Port signal access
// =============================================================================

namespace {

struct PortView {
  bool req_ready;
  bool rsp_valid;
  int tag;
  XlateRsp rsp;
};

template <typename Dut>
PortView read_port(Dut& dut, int hart, int port) {
  PortView view{};
  if (port == kItlb) {
    view.req_ready = get_bits(dut.itlb_req_ready_o, hart, 1);
    view.rsp_valid = get_bits(dut.itlb_rsp_valid_o, hart, 1);
    view.tag = static_cast<int>(lane(dut.itlb_rsp_tag_o, hart, kTagBits));
    view.rsp.fault = get_bits(dut.itlb_rsp_fault_o, hart, 1);
    view.rsp.pa = lane(dut.itlb_rsp_paddr_o, hart, kPaBits);
    view.rsp.cause = static_cast<int>(lane(dut.itlb_rsp_cause_o, hart, 5));
    view.rsp.tval = lane(dut.itlb_rsp_tval_o, hart, 64);
    view.rsp.tval2 = lane(dut.itlb_rsp_tval2_o, hart, 64);
    view.rsp.implicit = get_bits(dut.itlb_rsp_implicit_o, hart, 1);
  } else {
    view.req_ready = get_bits(dut.dtlb_req_ready_o, hart, 1);
    view.rsp_valid = get_bits(dut.dtlb_rsp_valid_o, hart, 1);
    view.tag = static_cast<int>(lane(dut.dtlb_rsp_tag_o, hart, kTagBits));
    view.rsp.fault = get_bits(dut.dtlb_rsp_fault_o, hart, 1);
    view.rsp.pa = lane(dut.dtlb_rsp_paddr_o, hart, kPaBits);
    view.rsp.cause = static_cast<int>(lane(dut.dtlb_rsp_cause_o, hart, 5));
    view.rsp.tval = lane(dut.dtlb_rsp_tval_o, hart, 64);
    view.rsp.tval2 = lane(dut.dtlb_rsp_tval2_o, hart, 64);
    view.rsp.implicit = get_bits(dut.dtlb_rsp_implicit_o, hart, 1);
  }
  return view;
}

template <typename Dut>
void write_port(Dut& dut, int hart, int port, bool valid, int tag, const XlateReq& req) {
  if (port == kItlb) {
    set_bits(dut.itlb_req_valid_i, hart, 1, valid);
    set_lane(dut.itlb_req_tag_i, hart, kTagBits, tag);
    set_lane(dut.itlb_req_vaddr_i, hart, 64, req.va);
    set_bits(dut.itlb_req_priv_u_i, hart, 1, req.priv_u);
    set_bits(dut.itlb_req_virt_i, hart, 1, req.virt);
  } else {
    set_bits(dut.dtlb_req_valid_i, hart, 1, valid);
    set_lane(dut.dtlb_req_tag_i, hart, kTagBits, tag);
    set_lane(dut.dtlb_req_vaddr_i, hart, 64, req.va);
    set_bits(dut.dtlb_req_store_i, hart, 1, req.access == kStore);
    set_bits(dut.dtlb_req_priv_u_i, hart, 1, req.priv_u);
    set_bits(dut.dtlb_req_virt_i, hart, 1, req.virt);
    set_bits(dut.dtlb_req_hlvx_i, hart, 1, req.hlvx);
  }
}

}  // namespace

// =============================================================================
// Behavioral core port
// =============================================================================

int CorePort::inflight() const {
  int count = 0;
  for (bool busy : busy_) count += busy;
  return count;
}

uint64_t CorePort::oldest_accept() const {
  uint64_t oldest = ~uint64_t{0};
  for (int tag = 0; tag < kTags; ++tag) {
    if (busy_[tag]) oldest = std::min(oldest, record_[tag].accept_cycle);
  }
  return oldest;
}

void CorePort::abandon() {
  for (bool& busy : busy_) busy = false;
  presenting_ = false;
  fire_ = false;
  rsp_valid_ = false;
}

void CorePort::sample(Env& env) {
  Vpt_top& dut = env.dut();
  const PortView view = read_port(dut, hart, port);
  const char* name = port == kItlb ? "ITLB" : "DTLB";
  const uint64_t now = env.cycle();

  // The simulator models an asynchronous reset by its edge, so a flop whose reset net starts
  // low is reset only at the first clock edge. The checks start after that edge.
  if (env.in_reset() || env.reset_release_cycles() > 0) {
    if (env.cycle() == 0) {
      fire_ = false;
      return;
    }
    if (view.req_ready) env.fail_later(format("hart %d %s ready during reset", hart, name));
    if (view.rsp_valid) env.fail_later(format("hart %d %s response during reset", hart, name));
    fire_ = false;
    return;
  }

  fire_ = presenting_ && view.req_ready;
  if (env.options.verbose && view.req_ready != was_ready_) {
    env.note(format("hart %d %s ready %d", hart, name, view.req_ready));
  }
  was_ready_ = view.req_ready;

  // Response
  if (view.rsp_valid) {
    if (!busy_[view.tag]) {
      env.fail(format("hart %d %s response with tag %d, which is not outstanding", hart, name, view.tag));
    }
    const Accepted& record = record_[view.tag];
    last_latency = now - record.accept_cycle;
    ++answered;
    if (env.check) {
      const std::string error = env.check(record, view.rsp, now);
      if (!error.empty()) {
        env.fail(format("hart %d %s tag %d va 0x%llx accepted at %llu: %s", hart, name, view.tag,
                        (unsigned long long)record.req.va, (unsigned long long)record.accept_cycle,
                        error.c_str()));
      }
    }
    if (env.options.verbose) {
      env.note(format("hart %d %s answer tag %d fault %d pa 0x%llx cause %d tval2 0x%llx", hart, name, view.tag,
                      view.rsp.fault, (unsigned long long)view.rsp.pa, view.rsp.cause,
                      (unsigned long long)view.rsp.tval2));
    }
    last_rsp = view.rsp;
    last_record = record;
    if (on_response) on_response(record, view.rsp, now);
    busy_[view.tag] = false;
  }

  // Acceptance
  if (fire_) {
    Accepted& record = record_[present_tag_];
    record.hart = hart;
    record.port = port;
    record.tag = present_tag_;
    record.id = env.next_request_id++;
    record.req = present_;
    record.csr = env.csr[hart];
    record.accept_cycle = now;
    record.event_stamp = env.event_stamp ? env.event_stamp() : 0;
    busy_[present_tag_] = true;
    ++accepted;
    if (env.options.verbose) {
      env.note(format("hart %d %s accept tag %d va 0x%llx access %d", hart, name, present_tag_,
                      (unsigned long long)present_.va, present_.access));
    }
  }
}

void CorePort::drive(Env& env) {
  Vpt_top& dut = env.dut();
  if (env.in_reset()) {
    abandon();
    write_port(dut, hart, port, false, 0, XlateReq());
    return;
  }

  if (fire_) presenting_ = false;
  fire_ = false;

  if (!presenting_ && inflight() < max_inflight && env.chance(rate)) {
    XlateReq next;
    bool have = false;
    if (!queue_.empty()) {
      next = queue_.front();
      queue_.erase(queue_.begin());
      have = true;
    } else if (source) {
      have = source.next(next);
      if (!have) source.exhausted = true;
    }
    if (have) {
      int free_tags[kTags];
      int count = 0;
      for (int tag = 0; tag < kTags; ++tag) {
        if (!busy_[tag]) free_tags[count++] = tag;
      }
      present_tag_ = free_tags[env.random(0, count - 1)];
      present_ = next;
      if (port == kItlb) present_.access = kFetch;
      presenting_ = true;
    }
  }
  write_port(dut, hart, port, presenting_, present_tag_, present_);
}

// =============================================================================
// Environment
// =============================================================================

Env::Env(const Options& opts) : options(opts), rng_(opts.seed) {
  native_ = opts.native;
  watchdog = opts.watchdog;
  context_.reset(new VerilatedContext);
  context_->fatalOnError(false);
  context_->randReset(opts.zero_init ? 0 : 2);
  context_->randSeed(static_cast<int>(opts.seed & 0x7FFFFFFF));
  dut_.reset(new Vpt_top(context_.get(), "top"));
  axi_.reset(new AxiSub(*this));
  apb_.reset(new ApbDriver(*this));
  cores_.resize(kNumHarts * 2);
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      cores_[hart * 2 + port].hart = hart;
      cores_[hart * 2 + port].port = port;
    }
  }
  // A falling edge on rst_ni so that the asynchronous reset takes effect at time 0
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->cold_rst_ni = 1;
  dut_->eval();
  context_->timeInc(1);
  dut_->rst_ni = 0;
  dut_->cold_rst_ni = 0;
  dut_->cluster_id_i = 0;
  dut_->xc_tx_credit_i = 0;
  dut_->xc_rx_valid_i = 0;
  dut_->xc_rx_head_i = 0;
  dut_->xc_rx_tail_i = 0;
  dut_->xc_rx_vc_i = 0;
  dut_->xc_rx_flit_i = 0;
  dut_->eval();
}

// Coverage builds write one data file a run, named by build, test and seed,
// into PT_COVERAGE_DIR, so that parallel runs never share a file
Env::~Env() {
  dut_->final();
#if VM_COVERAGE
  const char* folder = std::getenv("PT_COVERAGE_DIR");
  const std::string path = std::string(folder ? folder : ".") + (native_ ? "/native-" : "/hyp-") +
                           options.test + "-" + std::to_string(options.seed) + ".dat";
  context_->coveragep()->write(path.c_str());
#endif
}

bool Env::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

uint64_t Env::random(uint64_t lo, uint64_t hi) {
  if (hi <= lo) return lo;
  return std::uniform_int_distribution<uint64_t>(lo, hi)(rng_);
}

void Env::fail(const std::string& reason) {
  throw TestFailure(format("cycle %llu: ", (unsigned long long)cycle_) + reason);
}

void Env::fail_later(const std::string& reason) {
  if (!deferred_.empty()) return;
  deferred_ = format("cycle %llu: ", (unsigned long long)cycle_) + reason;
  note("check failed, test continues: " + reason);
}

void Env::note(const std::string& text) {
  std::printf("[%llu] %s\n", (unsigned long long)cycle_, text.c_str());
}

void Env::drive_csr() {
  Vpt_top& dut = *dut_;
  for (int hart = 0; hart < kNumHarts; ++hart) {
    const HartCsr& value = csr[hart];
    set_lane(dut.hart_satp_i, hart, 64, value.satp);
    set_lane(dut.hart_vsatp_i, hart, 64, value.vsatp);
    set_lane(dut.hart_hgatp_i, hart, 64, value.hgatp);
    set_bits(dut.hart_sum_i, hart, 1, value.sum);
    set_bits(dut.hart_mxr_i, hart, 1, value.mxr);
    set_bits(dut.hart_vsum_i, hart, 1, value.vsum);
    set_bits(dut.hart_vmxr_i, hart, 1, value.vmxr);
    set_bits(dut.hart_adue_i, hart, 1, value.adue);
    set_bits(dut.hart_hadue_i, hart, 1, value.hadue);
  }
}

// One clock: sample handshakes with inputs settled, clock edge, then drive
void Env::step() {
  drive_csr();
  dut_->clk_i = 0;
  dut_->eval();
  context_->timeInc(1);

  axi_->sample();
  apb_->sample();
  for (CorePort& core : cores_) core.sample(*this);
  for (auto& sampler : samplers) sampler();

  dut_->clk_i = 1;
  dut_->eval();
  context_->timeInc(1);
  ++cycle_;
  if (!in_reset() && release_count_ > 0) --release_count_;

  if (context_->gotError()) fail("RTL assertion failed (see the simulator message above)");

  axi_->drive();
  apb_->drive();
  for (CorePort& core : cores_) core.drive(*this);
  for (auto& monitor : monitors) monitor();

  if (cycle_ > watchdog) fail(format("watchdog: %llu cycles", (unsigned long long)watchdog));
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= limit) {
      fail(format("%s did not finish within %llu cycles", what, (unsigned long long)limit));
    }
    step();
  }
}

void Env::assert_reset(bool asserted) {
  rst_n_ = !asserted;
  dut_->rst_ni = !asserted;
  // The power-on cold reset ends with the first release
  if (!asserted) {
    cold_n_ = true;
    dut_->cold_rst_ni = 1;
  }
  if (asserted) {
    release_count_ = kResetRelease;
  }
}

void Env::assert_cold_reset(bool asserted) {
  cold_n_ = !asserted;
  dut_->cold_rst_ni = !asserted;
  if (asserted) release_count_ = kResetRelease;
}

void Env::cold_reset(int cycles) {
  assert_cold_reset(true);
  run(cycles);
  assert_cold_reset(false);
  run(kResetRelease);
}

void Env::reset(int cycles) {
  assert_reset(true);
  run(cycles);
  assert_reset(false);
  run(kResetRelease);
}

void Env::finish() {
  if (in_reset()) return;
  for (CorePort& core : cores_) core.source = nullptr;
  run_until([this] { return all_cores_idle(); }, 20000, "answer to every accepted request");
  for (auto& check : final_checks) check();
}

bool Env::all_cores_idle() const {
  for (const CorePort& core : cores_) {
    if (!core.idle()) return false;
  }
  return true;
}

uint64_t Env::total_answered() const {
  uint64_t total = 0;
  for (const CorePort& core : cores_) total += core.answered;
  return total;
}

}  // namespace tb
