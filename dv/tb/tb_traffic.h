// =============================================================================
// tb_traffic.h : random translation traffic over a set of pages
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "tb_world.h"

namespace tb {

// Loads, stores and fetches on every port of every hart, up to limit requests
inline void start_traffic(World& world, const std::vector<uint64_t>& pages, double rate, uint64_t* issued,
                          uint64_t limit, double store_share = 0.3) {
  Env& env = world.env;
  for (int hart = 0; hart < kNumHarts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      CorePort& core = env.core(hart, port);
      core.rate = rate;
      core.source = [&env, &pages, issued, limit, port, store_share](XlateReq& req) {
        if (*issued >= limit) return false;
        ++*issued;
        req.va = pages[env.random(0, pages.size() - 1)] + (env.random(0, 511) << 3);
        req.access = port == kItlb ? kFetch : (env.chance(store_share) ? kStore : kLoad);
        return true;
      };
    }
  }
}

inline void stop_traffic(World& world) {
  for (int hart = 0; hart < kNumHarts; ++hart) {
    world.env.core(hart, kItlb).source = nullptr;
    world.env.core(hart, kDtlb).source = nullptr;
  }
}

}  // namespace tb
