// =============================================================================
// chip_tests.cpp : eight-cluster tests
// =============================================================================

#include <algorithm>

#include "chip_test.h"
#include "chip_world.h"

using namespace chip;
using tb::format;

namespace {

constexpr uint32_t kEveryCluster = 0xFF;

// Probes every tracked page on a request's targets once it completes
void probe_on_complete(ChipWorld& world, int index) {
  world.requests[index].on_complete = [&world](Request& request) { world.probe_targets(request); };
}

}  // namespace

// =============================================================================
// Bring-up
// =============================================================================

// Registers and translations on every hart, and one local request per cluster
CHIP_TEST(chip_smoke) {
  ChipWorld& world = ChipWorld::create(env);
  world.start();
  world.start_traffic(0.2);
  env.run(1000);

  for (int cluster = 0; cluster < kClusters; ++cluster) {
    const uint64_t page = world.track(cluster);
    for (int hart = 0; hart < kHarts; ++hart) world.probe(cluster, hart, page);
  }
  world.drain();
  world.start_traffic(0.2);

  std::vector<int> local;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    const uint64_t page = kTrackedVa + (uint64_t(cluster) << 12);
    const int gen = world.remap(page);
    const int hart = cluster % kHarts;
    local.push_back(world.ring(cluster, hart, world.every_hart(1u << cluster), {ChipWorld::addr_action(page)},
                               {{page, gen}}));
    probe_on_complete(world, local.back());
  }
  world.wait_all();
  world.stop_traffic();
  world.drain();
  for (int index : local) {
    if (world.requests[index].seq != 1) env.fail("first request of a cluster not numbered 1");
  }
  if (world.probes_answered < 2u * kClusters * kHarts) env.fail("probes not answered");
}
