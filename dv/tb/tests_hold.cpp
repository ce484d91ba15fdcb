// ============================================================================
// tests_hold.cpp  Request hold across recoveries and mode changes
// ============================================================================

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint64_t HELD     = ~0ull >> 2;
constexpr int      OWN_LINE   = 5;
constexpr int      CORE1_LINE = 9;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig hold_program(const Options &o) {
  ProgramConfig p;
  p.seed        = o.seed;
  p.ops         = o.cycles ? uint32_t(o.cycles) : 20000;
  p.debug_words = true;
  return p;
}

RigConfig rig_config(const ProgramConfig &p) {
  RigConfig r;
  r.program               = p;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  return r;
}

// Two shared lines raised at fixed fractions of the ideal run and held
std::vector<IrqPulse> held_irqs(const ProgramConfig &p) {
  DirectRig rig(rig_config(p));
  rig.run();
  uint64_t length = rig.core().cycles();
  return {{length * 35 / 100, 3, HELD}, {length * 60 / 100, 47, HELD}};
}

void power_up(Harness &h, uint32_t epoch_timer) {
  h.set_core_reset(true);
  h.set_ref_reset(true);
  h.run(140);
  h.set_ref_reset(false);
  h.run(10);
  h.set_core_reset(false);
  h.regs().reset();
  h.release().reset();
  h.clear_checkpoint();
  if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
  h.run(100);
  if (epoch_timer) h.apb_write(reg::EPOCH_TIMER, epoch_timer);
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

bool wait_running(Harness &h) {
  return h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                     "start-up with the fence open");
}

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

int output_bit(const std::string &name) {
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == name) return bit;
  }
  return -1;
}

void check_count(Harness &h, const char *what, uint64_t seen0, uint64_t seen1, uint64_t want) {
  std::array<uint64_t, 2> seen{seen0, seen1};
  for (int c = 0; c < 2; ++c)
    if (seen[c] != want)
      h.fail("core " + std::to_string(c) + " ran the " + what + " " + std::to_string(seen[c]) + " times, expected " +
             std::to_string(want));
}

// ----------------------------------------------------------------------------
// Request held across a commit and a recovery
// ----------------------------------------------------------------------------
// Core 0's own line is raised and held. Once its handler has run and the
// next epoch has committed with the taken flag set, a flipped core 1 output
// rolls back to that checkpoint. The handler must not run again, so the
// counts and the images equal those of the fault-free run.
void held_request_run(const Options &o, int argc, char **argv, Failures &failures, bool debug) {
  ProgramConfig p          = hold_program(o);
  std::vector<IrqPulse> shared = held_irqs(p);
  uint64_t raise           = 2000 + o.seed % 1000;

  RigConfig rig = rig_config(p);
  rig.irqs      = shared;
  if (debug)
    rig.debug = {{raise, 0, HELD}};
  else
    rig.irqs.push_back({raise, OWN_LINE, HELD});
  DirectRig ideal(rig);
  std::string error = ideal.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  uint64_t want_debug = ideal.core().debug_count();
  uint64_t want_irqs  = ideal.core().state(CoreModel::IRQ_COUNT);
  Expected expected   = ideal.expected();

  Harness h(o, p, default_system(o), argc, argv);
  for (const auto &q : shared) h.add_irq({q.cycle + 400, q.line, q.length});
  h.check_lines(true);
  power_up(h, 4000);
  if (wait_running(h)) {
    h.run(raise);
    if (debug)
      h.set_core_debug(0, true);
    else
      h.set_core_irq(0, 1ull << OWN_LINE);
    auto served = [&] {
      const CoreModel &core = h.core(0);
      if (debug) return core.debug_count() > 0;
      return (core.state(CoreModel::IRQ_PREV) >> OWN_LINE & 1) && core.state(CoreModel::IRQ_ACTIVE) == 0;
    };
    bool ok = h.run_until(served, 60000, "the handler of the held request");
    uint64_t commits = h.commits();
    ok = ok && h.run_until([&] { return h.commits() > commits || h.failstop(); }, 30000, "the commit after the handler");
    ok = ok && !h.failstop();
    if (ok) {
      uint64_t at = h.now();
      bool flag   = debug ? h.core(0).state(CoreModel::DEBUG) & 1
                          : h.core(0).state(CoreModel::IRQ_PREV) >> OWN_LINE & 1;
      if (!flag) h.fail("taken flag of the held request clear after the commit");
      h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window");
      h.flip_output(1, output_bit("axi.ar[20]"), h.now() + 1);
      h.run(2);
      if (!h.run_until([&] { return h.core(1).in_reset() || h.failstop(); }, 3000, "the reset of the recovery"))
        ok = false;
      std::printf("%s request held from cycle %llu, commit at cycle %llu, recovery at cycle %llu\n",
                  debug ? "debug" : "interrupt", (unsigned long long)(raise + 1), (unsigned long long)at,
                  (unsigned long long)h.now());
    }
    if (ok && !h.failstop()) {
      h.finish(expected, false);
      uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
      if (recoveries != 1) h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected 1");
      if (h.lines().holdoffs() == 0) h.fail("no recovery hold-off seen on the lines");
      check_count(h, "debug handler", h.core(0).debug_count(), h.core(1).debug_count(), want_debug);
      check_count(h, "interrupt handlers", h.core(0).state(CoreModel::IRQ_COUNT),
                  h.core(1).state(CoreModel::IRQ_COUNT), want_irqs);
    }
  }
  if (h.failstop()) h.fail("fail-stop in a run with one transient");
  h.check_no_corruption();
  adopt(h, failures);
}

void test_held_debug_recovery(const Options &o, int argc, char **argv, Failures &failures) {
  held_request_run(o, argc, argv, failures, true);
}

void test_held_irq_recovery(const Options &o, int argc, char **argv, Failures &failures) {
  held_request_run(o, argc, argv, failures, false);
}

// ----------------------------------------------------------------------------
// Taken flags at mode changes
// ----------------------------------------------------------------------------
// Split mode starts for the harness at the resume that ends the clear
// window, because core 1 runs its handler first and core 0's reads would
// otherwise be taken for lock-mode reads.
bool enter_split(Harness &h) {
  h.expect_split_entry();
  h.set_observer([&h] {
    if (!h.split() && h.lines().split()) h.start_split();
  });
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  bool ok = h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode");
  h.set_observer({});
  if (ok) h.set_split(true);
  return ok;
}

bool enter_lock(Harness &h, int source) {
  uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
  h.set_capture_core(source);
  h.apb_write(reg::CTRL, ctrl | (source ? reg::CTRL_LOCK_SRC : 0));
  if (!h.run_until([&] { return h.core(1).in_reset(); }, 20000, "the lock-entry reset")) return false;
  h.set_split(false);
  bool locked = h.run_until([&] {
    return !h.core(0).in_reset() && !h.core(0).halted() && h.fence_open() &&
           !(read_reg(h, reg::STATUS) & reg::STATUS_MODE);
  }, 20000, "lock mode with the fence open");
  h.set_capture_core(0);
  return locked;
}

// Core 0's debug line is served in lock mode and stays high. Core 1's own
// line rises in lock mode, where it is ignored. At the lock exit core 1
// starts split mode with clear flags and takes its line once, while core 0
// keeps its flag. A lock entry from core 1 with its line still high gives
// both cores core 1's set flag, so nothing is taken until that line falls
// and rises again. Core 0's line no longer drives lock mode.
void test_mode_change_flags(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = hold_program(o);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 16000;
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  Harness h(o, p, default_system(o), argc, argv);
  h.check_lines(true);
  power_up(h, 0);
  auto counts = [&](uint64_t want0, uint64_t want1, const std::string &when) {
    for (int c = 0; c < 2; ++c) {
      uint64_t want = c ? want1 : want0;
      if (h.core(c).debug_count() != want)
        h.fail("core " + std::to_string(c) + " ran its debug handler " + std::to_string(h.core(c).debug_count()) +
               " times " + when + ", expected " + std::to_string(want));
    }
  };
  auto both = [&](uint64_t want) {
    return [&h, want] { return h.core(0).debug_count() >= want && h.core(1).debug_count() >= want; };
  };

  bool ok = wait_running(h);
  if (ok) {
    h.run(1500);
    h.set_core_debug(0, true);
    ok = h.run_until(both(1), 20000, "core 0's debug request in lock mode");
  }
  if (ok) {
    h.set_core_debug(1, true);
    h.run(3000);
    counts(1, 1, "with core 1's own line high in lock mode");
    ok = enter_split(h);
  }
  if (ok) {
    if (h.lines().clear_windows() != 1)
      h.fail(std::to_string(h.lines().clear_windows()) + " lock-exit clear windows seen on the lines, expected 1");
    h.run_until([&] { return h.core(1).debug_count() >= 2; }, 20000, "core 1's own debug request in split mode");
    h.run(3000);
    counts(1, 2, "after the lock exit with both lines held");
    ok = enter_lock(h, 1);
  }
  if (ok) {
    if (h.lines().lock_source() != 1) h.fail("line checker did not follow the lock entry from core 1");
    counts(2, 2, "after the lock entry from core 1");
    h.run(4000);
    counts(2, 2, "in lock mode from core 1 with its line held");

    h.set_core_debug(0, false);
    h.run(1000);
    h.set_core_debug(0, true);
    h.run(4000);
    counts(2, 2, "after core 0's line fell and rose in lock mode from core 1");

    h.set_core_debug(1, false);
    h.run(1000);
    h.set_core_debug(1, true);
    ok = h.run_until(both(3), 20000, "core 1's debug request in lock mode from core 1");
    h.run(2000);
    counts(3, 3, "after core 1's line fell and rose in lock mode from core 1");

    // Interrupt lines follow the same source
    h.set_core_irq(0, 1ull << OWN_LINE);
    h.set_core_irq(1, 1ull << CORE1_LINE);
    h.run(4000);
    for (int c = 0; c < 2; ++c) {
      uint64_t taken = h.core(c).state(CoreModel::IRQ_PREV);
      if (!(taken >> CORE1_LINE & 1) || (taken >> OWN_LINE & 1))
        h.fail("core " + std::to_string(c) + " interrupt flags " + std::to_string(taken) +
               " in lock mode from core 1, expected line " + std::to_string(CORE1_LINE) + " alone");
    }
    std::printf("lock exit and entry from core 1 with held debug lines, done at cycle %llu\n",
                (unsigned long long)h.now());
    if (h.core(0).finished()) h.fail("the program ended before the mode changes did, lengthen it");
  }
  if (ok) h.run_until([&] { return h.core(0).finished() || h.failstop(); }, 1000000, "the end of the program");
  if (h.failstop()) h.fail("fail-stop around the mode changes");
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct Registrar {
  Registrar() {
    auto &r                  = test_registry();
    r["held_debug_recovery"] = test_held_debug_recovery;
    r["held_irq_recovery"]   = test_held_irq_recovery;
    r["mode_change_flags"]   = test_mode_change_flags;
  }
} registrar;

}  // namespace
