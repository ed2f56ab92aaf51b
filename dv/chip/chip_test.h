// =============================================================================
// chip_test.h : test registry of the chip testbench
// =============================================================================

#pragma once

#include <functional>
#include <map>
#include <string>

#include "chip_env.h"

namespace chip {

using TestBody = std::function<void(ChipEnv&)>;

std::map<std::string, TestBody>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestBody body) { test_registry()[name] = std::move(body); }
};

// Measured figures, printed before the summary line
void report_figure(const std::string& name, double value, const std::string& unit);

}  // namespace chip

#define CHIP_TEST(name)                                                 \
  static void test_##name(chip::ChipEnv& env);                          \
  static chip::TestRegistrar registrar_##name(#name, test_##name);      \
  static void test_##name(chip::ChipEnv& env)
