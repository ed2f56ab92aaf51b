// =============================================================================
// tb_apb.cpp : APB4 manager driver
// =============================================================================

#include "tb_apb.h"

namespace tb {

void ApbDriver::post(bool write, uint32_t addr, uint32_t data, std::function<void(const ApbResult&)> done,
                     uint32_t strobe) {
  Op op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.strobe = strobe;
  op.done = std::move(done);
  queue_.push_back(std::move(op));
}

ApbResult ApbDriver::write(uint32_t addr, uint32_t data, uint32_t strobe) {
  ApbResult result;
  bool done = false;
  post(true, addr, data, [&](const ApbResult& r) { result = r; done = true; }, strobe);
  env_.run_until([&] { return done; }, 100000, "APB write");
  return result;
}

ApbResult ApbDriver::read(uint32_t addr) {
  ApbResult result;
  bool done = false;
  post(false, addr, 0, [&](const ApbResult& r) { result = r; done = true; });
  env_.run_until([&] { return done; }, 100000, "APB read");
  return result;
}

void ApbDriver::flush() {
  queue_.clear();
  state_ = kIdle;
}

// =============================================================================
// Sample: end of the access phase
// =============================================================================

void ApbDriver::sample() {
  Vpt_top& dut = env_.dut();
  finished_ = false;
  if (state_ != kAccess) return;
  if (!dut.apb_pready_o) {
    if (++waits_ > max_wait) env_.fail(format("APB access to 0x%x never completed", queue_.front().addr));
    return;
  }
  result_.data = dut.apb_prdata_o;
  result_.error = dut.apb_pslverr_o;
  result_.cycle = env_.cycle();
  result_.wait_states = waits_;
  finished_ = true;
}

// =============================================================================
// Drive: setup and access phases
// =============================================================================

void ApbDriver::drive() {
  Vpt_top& dut = env_.dut();

  if (env_.in_reset()) {
    flush();
    dut.apb_psel_i = 0;
    dut.apb_penable_i = 0;
    return;
  }

  if (finished_) {
    Op op = std::move(queue_.front());
    queue_.pop_front();
    state_ = kIdle;
    if (op.done) op.done(result_);
  }

  if (state_ == kSetup) {
    state_ = kAccess;
    waits_ = 0;
  } else if (state_ == kIdle && !queue_.empty()) {
    state_ = kSetup;
    const Op& op = queue_.front();
    dut.apb_paddr_i = op.addr;
    dut.apb_pwrite_i = op.write;
    dut.apb_pwdata_i = op.write ? op.data : 0;
    dut.apb_pstrb_i = op.write ? op.strobe : 0;
    dut.apb_pprot_i = 0;
  }

  dut.apb_psel_i = state_ != kIdle;
  dut.apb_penable_i = state_ == kAccess;
}

}  // namespace tb
