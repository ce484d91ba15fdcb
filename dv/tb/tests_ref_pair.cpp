// ============================================================================
// tests_ref_pair.cpp  Stuck nodes on the reference alarm pairs
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

ProgramConfig pair_workload(const Options &o) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : 20000;
  return p;
}

SubordinateConfig pair_system(const Options &o) {
  SubordinateConfig s;
  s.seed = o.seed;
  return s;
}

// ----------------------------------------------------------------------------
// One node held from a self-test window on
// ----------------------------------------------------------------------------
// Neither the watchdog nor the clock monitor is enabled and both clocks are
// nominal, so nothing but the stuck node can raise the source.
void stuck_pair(const Options &o, int argc, char **argv, Failures &failures, int point, int source) {
  std::vector<std::string> words(argv, argv + argc);
  words.push_back("+tb_stuck_ref_rail=" + std::to_string(point));
  words.push_back("+tb_stuck_after=1000");
  std::vector<char *> args;
  for (auto &word : words) args.push_back(word.data());

  Harness h(o, pair_workload(o), pair_system(o), int(args.size()), args.data());
  power_up(h);
  if (h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                  "start-up with the fence open")) {
    if (h.fault_status()) h.fail("a fault source raised before the stuck node is applied");
    h.assertions(false);
    uint64_t start = h.now();
    if (h.run_until([&] { return (h.fault_status() >> source & 1) != 0; }, 4096 + 2000,
                    "source " + std::to_string(source) + " in the status")) {
      std::printf("source %d raised %llu cycles after start-up\n", source,
                  (unsigned long long)(h.now() - start));
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

void test_wdt_rail_stuck(const Options &o, int argc, char **argv, Failures &failures) {
  stuck_pair(o, argc, argv, failures, 0, SRC_WDT);
}

void test_clkmon_rail_stuck(const Options &o, int argc, char **argv, Failures &failures) {
  stuck_pair(o, argc, argv, failures, 1, SRC_CLKMON);
}

void test_ref_toggle_stuck(const Options &o, int argc, char **argv, Failures &failures) {
  stuck_pair(o, argc, argv, failures, 2, SRC_REF_STOP);
}

struct RefPairRegistrar {
  RefPairRegistrar() {
    auto &r                 = test_registry();
    r["wdt_rail_stuck"]     = test_wdt_rail_stuck;
    r["clkmon_rail_stuck"]  = test_clkmon_rail_stuck;
    r["ref_toggle_stuck"]   = test_ref_toggle_stuck;
  }
} ref_pair_registrar;

}  // namespace
