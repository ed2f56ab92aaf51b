// =============================================================================
// tests_smoke.cpp : register reset values and access rules
// =============================================================================

#include "tb_test.h"
#include "tb_world.h"

using namespace tb;

TB_TEST(regs_identity) {
  World& world = World::create(env);
  ApbDriver& apb = env.apb();
  const ApbResult build = apb.read(kRegBuild);
  const uint32_t modes = env.native() ? kBuildSv57 : kBuildSv57 | kBuildSv57x4;
  const uint32_t expect = (env.native() ? 0u : 1u) | modes | (uint32_t(kNumHarts) << 8) | (kBuildRelease << 24);
  if (build.data != expect) env.fail(format("BUILD reads 0x%08x, expected 0x%08x", build.data, expect));

  // Reset values
  const struct {
    uint32_t addr;
    uint32_t value;
  } resets[] = {
      {kRegOnline, world.all_harts_mask()},
      {kRegSdTimeout, 0x0001'0000},
      {kRegErrStatus, 0},
      {0x040, 0},
      {0x080, 0xFFFF'FFFF},
      {0x084, 0xFFFF'FFFF},
      {0x088, 0xFFFF},
  };
  for (const auto& item : resets) {
    const ApbResult result = apb.read(item.addr);
    if (result.error || result.data != item.value) {
      env.fail(format("register 0x%03x reads 0x%08x (error %d), reset value 0x%08x", item.addr, result.data,
                      result.error, item.value));
    }
  }
  if (env.dut().irq_o) env.fail("irq_o high after reset");

  // A global register read takes one wait state
  if (build.wait_states != 1) env.fail(format("BUILD read took %d wait states", build.wait_states));

  // Read-only and unmapped addresses
  if (!apb.write(kRegId, 0).error) env.fail("write to ID completed without PSLVERR");
  if (!apb.read(0x0F00).error) env.fail("read of unmapped 0x0F00 completed without PSLVERR");

  // Partition masks; the G and nested ones do not exist in the NATIVE build
  apb.write(0x044, 0x0000'00F0);
  apb.write(0x048, 0x0000'0F00);
  apb.write(0x04C, 0x0000'F000);
  const uint32_t vs_mask = apb.read(0x044).data;
  const uint32_t g_mask = apb.read(0x048).data;
  const uint32_t nest_mask = apb.read(0x04C).data;
  if (vs_mask != 0xF0) env.fail(format("PART_VS[0] reads 0x%08x", vs_mask));
  if (g_mask != (env.native() ? 0u : 0xF00u)) env.fail(format("PART_G[0] reads 0x%08x", g_mask));
  if (nest_mask != (env.native() ? 0u : 0xF000u)) env.fail(format("PART_NEST[0] reads 0x%08x", nest_mask));

  // Byte strobes
  apb.write(kRegSdTimeout, 0x1234'5678);
  apb.write(kRegSdTimeout, 0xAAAA'AAAA, 0x2);
  const ApbResult timeout = apb.read(kRegSdTimeout);
  if (timeout.data != 0x1234'AA78) env.fail(format("SD_TIMEOUT reads 0x%08x after a strobed write", timeout.data));
}
