// ============================================================================
// tests_selftest2.cpp  Recover requests in the self-test, sweep in split mode
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig long_workload(const Options &o) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : 40000;
  return p;
}

SubordinateConfig plain_system(const Options &o) {
  SubordinateConfig s;
  s.seed = o.seed;
  return s;
}

void start_block(Harness &h) { power_up(h); }

bool wait_open(Harness &h) {
  return h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                     "start-up with the fence open");
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

void set_reaction(Harness &h, int source, Reaction reaction) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | uint32_t(reaction) << shift);
}

// ----------------------------------------------------------------------------
// Recover request inside a periodic self-test
// ----------------------------------------------------------------------------
// An external pair set to recover turns non-code so that its recover request
// reaches the comparator in the given test step. The request must end the
// test without a verdict, start exactly one recovery, and stop the pins from
// the close until the sequencer reopens the fence after the recovery's own
// test. The pair reaches the request four cycles after the pins change
// (two synchronizer stages, the persistence filter and the request register).
constexpr int PAIR         = 5;
constexpr int REQUEST_LEAD = 4;

void recover_at_step(Harness &h, int step) {
  uint32_t before = read_reg(h, reg::RECOVERY_COUNT);
  if (!h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window")) return;
  if (!h.run_until([&] { return h.in_selftest(); }, 6000, "a periodic self-test")) return;

  // Step 0 is the current cycle
  int busy = 0;
  for (int cycle = 0; cycle < step - REQUEST_LEAD; ++cycle) {
    h.cycle();
    busy += h.in_selftest() ? 1 : 0;
  }
  h.ext_alarm(PAIR, 0, 0);
  for (int cycle = 0; cycle < 2; ++cycle) {
    h.cycle();
    busy += h.in_selftest() ? 1 : 0;
  }
  h.ext_alarm(PAIR, 1, 0);
  while (h.in_selftest() && busy < 40) {
    h.cycle();
    busy += h.in_selftest() ? 1 : 0;
  }
  int ended = busy;
  if (ended != step) {
    h.fail("the self-test ended after step " + std::to_string(ended) + ", the request was aimed at step " +
           std::to_string(step));
  }

  // Stopped from the cycle after the close until the sequencer's reopen,
  // which is the first open fence outside a test window.
  h.run(2);
  uint64_t from    = h.now();
  bool     toggled = false;
  bool     reopened = h.run_until(
      [&] {
        toggled = toggled || h.pins_toggling(1);
        return h.fence_open() && !h.in_selftest();
      },
      8000, "the reopen after the recovery");
  if (toggled) h.fail("fail-safe pins toggled during the recovery from a request in step " + std::to_string(step));
  std::printf("step %d: test ended after %d busy cycles, fence reopened %llu cycles later\n", step, ended,
              (unsigned long long)(h.now() - from));
  if (!reopened) return;
  h.run(80);
  if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling after the recovery");

  uint32_t after = read_reg(h, reg::RECOVERY_COUNT);
  if (after != before + 1)
    h.fail("RECOVERY_COUNT rose by " + std::to_string(after - before) + " for a request in step " +
           std::to_string(step));
  uint64_t status = h.fault_status();
  if (status >> SRC_SELFTEST & 1) h.fail("self-test failure reported for a request in step " + std::to_string(step));
  if (!(status >> (SRC_EXT0 + PAIR) & 1)) h.fail("external pair not in the status");
  if (h.failstop()) h.fail("fail-stop after a recover request in step " + std::to_string(step));
  h.apb_write(reg::FCU_STATUS_HI, 1u << PAIR);
}

void test_recover_in_selftest(const Options &o, int argc, char **argv, Failures &failures) {
  Harness h(o, long_workload(o), plain_system(o), argc, argv);
  start_block(h);
  set_reaction(h, SRC_EXT0 + PAIR, REACT_RECOVER);
  if (wait_open(h)) {
    recover_at_step(h, 4);
    if (!h.failed()) recover_at_step(h, 12);
    h.check_no_corruption();
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Select sweep in split mode
// ----------------------------------------------------------------------------
// The select of one source is held at its configured value from the start-up
// self-test on. The period is set long, so the first sweep falls in split
// mode, where no self-test runs. The sweep must find the fault within one
// period of the split entry.
constexpr uint32_t SPLIT_PERIOD = 20000;

void test_split_sweep(const Options &o, int argc, char **argv, Failures &failures) {
  std::vector<std::string> words(argv, argv + argc);
  words.push_back("+tb_stuck_select");
  words.push_back("+tb_stuck_after=0");
  std::vector<char *> args;
  for (auto &word : words) args.push_back(word.data());

  ProgramConfig p = long_workload(o);
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  Harness h(o, p, plain_system(o), int(args.size()), args.data());
  start_block(h);
  h.apb_write(reg::SELFTEST_PERIOD, SPLIT_PERIOD);
  if (wait_open(h)) {
    h.assertions(false);
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    if (h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) {
      h.set_split(true);
      uint64_t entry = h.now();
      if (h.failstop()) h.fail("fail-stop before split mode, the sweep ran too early for this test");
      bool stopped = h.run_until([&] { return h.failstop(); }, 50000, "fail-stop in split mode");
      if (stopped) {
        std::printf("fail-stop %llu cycles after the split entry\n", (unsigned long long)(h.now() - entry));
        if (h.now() - entry > SPLIT_PERIOD + 200) h.fail("fail-stop later than one sweep period");
        h.run(50);
        if (!h.nmi()) h.fail("o_nmi low after fail-stop");
        if (h.pins_toggling(8)) h.fail("fail-safe pins still toggle after fail-stop");
      }
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

struct Selftest2Registrar {
  Selftest2Registrar() {
    auto &r                 = test_registry();
    r["recover_in_selftest"] = test_recover_in_selftest;
    r["split_sweep"]         = test_split_sweep;
  }
} selftest2_registrar;

}  // namespace
