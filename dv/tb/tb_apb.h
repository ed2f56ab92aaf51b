// =============================================================================
// tb_apb.h : APB4 manager driver
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>

#include "tb_env.h"

namespace tb {

struct ApbResult {
  uint32_t data = 0;
  bool     error = false;
  uint64_t cycle = 0;
  int      wait_states = 0;
};

class ApbDriver {
 public:
  explicit ApbDriver(Env& env) : env_(env) {}

  // Queued access; done runs when the access phase ends
  void post(bool write, uint32_t addr, uint32_t data, std::function<void(const ApbResult&)> done = {},
            uint32_t strobe = 0xF);

  // Blocking accesses; they advance the clock
  ApbResult write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF);
  ApbResult read(uint32_t addr);

  void flush();

  int max_wait = 2000;

  void sample();
  void drive();

 private:
  enum State { kIdle, kSetup, kAccess };

  struct Op {
    bool     write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t strobe = 0xF;
    std::function<void(const ApbResult&)> done;
  };

  Env& env_;
  std::deque<Op> queue_;
  State state_ = kIdle;
  int   waits_ = 0;
  bool  finished_ = false;
  ApbResult result_;
};

}  // namespace tb
