// ============================================================================
// tests_cbuf_check.cpp  Commit-buffer descriptor check at the top level
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint32_t REACT_RECOVER  = 3;
constexpr int      REACT_FIELD_W  = 4;
constexpr int      FAULT_AFTER    = 1500;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig check_workload(const Options &o) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : 20000;
  return p;
}

// CBUF_UE is source 11, field 3 of the second reaction register.
void react_cbuf_ue(Harness &h, uint32_t reaction) {
  uint32_t addr  = reg::FCU_REACT + 4 * (SRC_CBUF_UE / 8);
  int      shift = REACT_FIELD_W * (SRC_CBUF_UE % 8);
  uint32_t value = RegisterModel().value(addr);
  value          = (value & ~(0x7u << shift)) | reaction << shift;
  h.apb_write(addr, value);
}

// The harness arguments with the fault point armed
std::vector<std::string> fault_words(int argc, char **argv) {
  std::vector<std::string> words(argv, argv + argc);
  words.push_back("+tb_cbuf_aw_fault=" + std::to_string(FAULT_AFTER));
  return words;
}

std::vector<char *> word_pointers(std::vector<std::string> &words) {
  std::vector<char *> pointers;
  for (auto &word : words) pointers.push_back(word.data());
  return pointers;
}

bool running(Harness &h) {
  return h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                     "start-up with the fence open");
}

void expect_cbuf_ue(Harness &h) {
  uint64_t status = h.fault_status();
  if (!(status >> SRC_CBUF_UE & 1)) {
    char text[96];
    std::snprintf(text, sizeof text, "CBUF_UE not raised, fault status 0x%016llx", (unsigned long long)status);
    h.fail(text);
  }
}

// ----------------------------------------------------------------------------
// Write address fault ahead of the descriptor
// ----------------------------------------------------------------------------
// The harness inverts ID bit 0 of one buffered write address ahead of the
// descriptor and its encoder (+tb_cbuf_aw_fault). The descriptor check fails
// and raises CBUF_UE. The core model and the core port monitor fail the run
// if a B under the wrong ID reaches a core.
void test_cbuf_aw_fault_failstop(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = check_workload(o);
  SubordinateConfig system;
  system.seed = o.seed;
  std::vector<std::string> words = fault_words(argc, argv);
  std::vector<char *> args       = word_pointers(words);
  Harness h(o, program, system, int(args.size()), args.data());
  power_up(h);
  if (running(h)) {
    if (h.run_until([&] { return h.failstop() || h.probe().discard; }, 30000, "fail-stop from CBUF_UE")) {
      if (h.probe().discard) h.fail("recovery started, fail-stop was expected");
      h.run(200);
      expect_cbuf_ue(h);
    }
  }
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// With CBUF_UE set to recover, the recovery discards the epoch before the
// held B can leave, and the run ends with the images of the fault-free run.
void test_cbuf_aw_fault_recover(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = check_workload(o);
  Expected expected     = reference_run(program, failures);
  SubordinateConfig system;
  system.seed = o.seed;
  std::vector<std::string> words = fault_words(argc, argv);
  std::vector<char *> args       = word_pointers(words);
  Harness h(o, program, system, int(args.size()), args.data());
  power_up(h, [&] { react_cbuf_ue(h, REACT_RECOVER); });
  if (running(h)) {
    if (h.run_until([&] { return h.failstop() || h.probe().discard; }, 30000, "recovery from CBUF_UE")) {
      h.run(200);
      expect_cbuf_ue(h);
      h.run(3000);
      if (h.failstop()) {
        h.fail("fail-stop after CBUF_UE, recovery was expected");
      } else {
        uint32_t recoveries = h.apb_read(reg::RECOVERY_COUNT, false).data;
        if (recoveries == 0) h.fail("RECOVERY_COUNT is 0 after CBUF_UE");
        h.finish(expected, false);
      }
    }
  }
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct CbufCheckRegistrar {
  CbufCheckRegistrar() {
    auto &r                  = test_registry();
    r["cbuf_aw_fault_failstop"] = test_cbuf_aw_fault_failstop;
    r["cbuf_aw_fault_recover"]  = test_cbuf_aw_fault_recover;
  }
} cbuf_check_registrar;

}  // namespace
