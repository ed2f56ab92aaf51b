// =============================================================================
// chip_main.cpp : runs one chip test with one seed
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "chip_env.h"
#include "chip_test.h"

namespace chip {

std::map<std::string, TestBody>& test_registry() {
  static std::map<std::string, TestBody> registry;
  return registry;
}

namespace {
std::vector<std::string> figures;
}

void report_figure(const std::string& name, double value, const std::string& unit) {
  figures.push_back(tb::format("FIGURE %s %.3f %s", name.c_str(), value, unit.c_str()));
}

}  // namespace chip

double sc_time_stamp() { return 0; }

int main(int argc, char** argv) {
  chip::ChipOptions options;
  std::vector<std::string> positional;

  // Plusargs, or a bare test name and seed
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) {
      options.test = arg.substr(6);
    } else if (arg.rfind("+seed=", 0) == 0) {
      options.seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    } else if (arg.rfind("+watchdog=", 0) == 0) {
      options.watchdog = std::strtoull(arg.c_str() + 10, nullptr, 0);
    } else if (arg == "+zero_init") {
      options.zero_init = true;
    } else if (arg == "+verbose") {
      options.verbose = true;
    } else if (arg == "+list") {
      for (const auto& entry : chip::test_registry()) std::printf("%s\n", entry.first.c_str());
      return 0;
    } else if (arg[0] != '+') {
      positional.push_back(arg);
    }
  }
  if (options.test.empty() && !positional.empty()) options.test = positional[0];
  if (positional.size() > 1) options.seed = std::strtoull(positional[1].c_str(), nullptr, 0);

  const auto found = chip::test_registry().find(options.test);
  if (found == chip::test_registry().end()) {
    std::printf("FAIL %s %llu: no such test\n", options.test.c_str(), (unsigned long long)options.seed);
    return 2;
  }

  std::string reason;
  uint64_t cycles = 0;
  try {
    chip::ChipEnv env(options);
    try {
      found->second(env);
      env.finish();
    } catch (const tb::TestFailure& failure) {
      reason = failure.what();
    }
    if (reason.empty()) reason = env.failure();
    cycles = env.cycle();
  } catch (const tb::TestFailure& failure) {
    reason = failure.what();
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  }

  for (const std::string& line : chip::figures) std::printf("%s\n", line.c_str());
  std::printf("CYCLES %llu\n", (unsigned long long)cycles);
  if (reason.empty()) {
    std::printf("PASS %s %llu\n", options.test.c_str(), (unsigned long long)options.seed);
    std::fflush(stdout);
    return 0;
  }
  std::printf("FAIL %s %llu: %s\n", options.test.c_str(), (unsigned long long)options.seed, reason.c_str());
  std::fflush(stdout);
  return 1;
}
