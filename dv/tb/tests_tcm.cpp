// ============================================================================
// tests_tcm.cpp  TCM write-path fault campaign rows
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr int PATH_DATA  = 0;
constexpr int PATH_CHECK = 1;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig tcm_workload(const Options &o, bool partial) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : 20000;
  // Any nonzero rate gives a quarter of the TCM stores partial strobes
  if (partial) p.bstore_pm = 20;
  return p;
}

void start(Harness &h) { power_up(h); }

bool running(Harness &h) {
  return h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                     "start-up with the fence open");
}

// ----------------------------------------------------------------------------
// Stuck write-data bit
// ----------------------------------------------------------------------------
// The bit is held stuck from a point in the run until the recovery that it
// causes starts, then released. The run must recover, raise the TCM
// uncorrectable source, release no corrupted write and end with the loads,
// the TCM read-back and the system images of the fault-free run.
void tcm_stuck_run(const Options &o, int argc, char **argv, Failures &failures, int path, bool partial) {
  ProgramConfig program = tcm_workload(o, partial);
  Expected expected     = reference_run(program, failures);
  SubordinateConfig system;
  system.seed = o.seed;
  Harness h(o, program, system, argc, argv);
  start(h);
  if (running(h)) {
    h.run(800 + o.seed % 400);
    bool value = (o.seed / 2) % 2;
    h.force_tcm(path, true, value, partial);
    bool caught = h.run_until([&] { return h.probe().discard || h.probe().replay || h.failstop(); }, 30000,
                              "a recovery from the stuck TCM write bit");
    h.force_tcm(path, false, value, partial);
    if (caught) {
      h.run(200);
      uint64_t status = h.fault_status();
      if (!(status >> SRC_TCM_UE & 1)) {
        char text[96];
        std::snprintf(text, sizeof text, "TCM_UE not raised, fault status 0x%016llx", (unsigned long long)status);
        h.fail(text);
      }
      h.run(3000);
      if (h.failstop()) {
        h.fail("fail-stop after a TCM write-path fault, recovery was expected");
      } else {
        uint32_t recoveries = h.apb_read(reg::RECOVERY_COUNT, false).data;
        if (recoveries == 0) h.fail("RECOVERY_COUNT is 0 after a TCM write-path fault");
        h.finish(expected, false);
      }
    }
  }
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

void test_tcm_data_full(const Options &o, int argc, char **argv, Failures &failures) {
  tcm_stuck_run(o, argc, argv, failures, PATH_DATA, false);
}

void test_tcm_data_partial(const Options &o, int argc, char **argv, Failures &failures) {
  tcm_stuck_run(o, argc, argv, failures, PATH_DATA, true);
}

void test_tcm_check_full(const Options &o, int argc, char **argv, Failures &failures) {
  tcm_stuck_run(o, argc, argv, failures, PATH_CHECK, false);
}

void test_tcm_check_partial(const Options &o, int argc, char **argv, Failures &failures) {
  tcm_stuck_run(o, argc, argv, failures, PATH_CHECK, true);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct TcmRegistrar {
  TcmRegistrar() {
    auto &r                   = test_registry();
    r["tcm_data_stuck_full"]    = test_tcm_data_full;
    r["tcm_data_stuck_partial"] = test_tcm_data_partial;
    r["tcm_check_stuck_full"]   = test_tcm_check_full;
    r["tcm_check_stuck_partial"] = test_tcm_check_partial;
  }
} tcm_registrar;

}  // namespace
