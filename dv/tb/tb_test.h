// =============================================================================
// tb_test.h : test registry
// =============================================================================

#pragma once

#include <functional>
#include <map>
#include <string>

#include "tb_env.h"

namespace tb {

using TestBody = std::function<void(Env&)>;

std::map<std::string, TestBody>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestBody body) { test_registry()[name] = std::move(body); }
};

// Measured figures, printed after the summary line
void report_figure(const std::string& name, double value, const std::string& unit);

}  // namespace tb

#define TB_TEST(name)                                                   \
  static void test_##name(tb::Env& env);                                \
  static tb::TestRegistrar registrar_##name(#name, test_##name);        \
  static void test_##name(tb::Env& env)
