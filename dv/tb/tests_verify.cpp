// ============================================================================
// tests_verify.cpp  Clock, watchdog, reset, rollback and debug tests
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint64_t CORE_PERIOD_PS = 2353;
constexpr uint64_t NOMINAL_REF_PS = 20000;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig workload(const Options &o) {
  ProgramConfig p;
  p.seed          = o.seed;
  p.ops           = o.cycles ? uint32_t(o.cycles) : 20000;
  p.ready_drop_pm = uint32_t(o.core_backpressure * 1000 + 0.5);
  return p;
}

SubordinateConfig system_config(const Options &o) {
  SubordinateConfig s;
  s.seed         = o.seed;
  s.ready_chance = 1.0 - o.backpressure;
  s.valid_chance = 1.0 - o.backpressure / 2;
  return s;
}

Expected ideal_run(const ProgramConfig &program, const std::vector<IrqPulse> &irqs, Failures &failures) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  r.irqs                  = irqs;
  DirectRig rig(r);
  std::string error = rig.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  return rig.expected();
}

// Two lines raised at fixed fractions of the ideal run and held
std::vector<IrqPulse> held_irqs(const ProgramConfig &program) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  DirectRig rig(r);
  rig.run();
  uint64_t length = rig.core().cycles();
  uint64_t held   = ~0ull >> 2;
  return {{length * 35 / 100, 3, held}, {length * 60 / 100, 47, held}};
}

void configure_skew(Harness &h) {
  if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
}

void power_up(Harness &h, const std::function<void()> &configure = {}) {
  h.set_core_reset(true);
  h.set_ref_reset(true);
  h.run(140);
  h.set_ref_reset(false);
  h.run(10);
  h.set_core_reset(false);
  h.regs().reset();
  h.release().reset();
  h.clear_checkpoint();
  configure_skew(h);
  // The core domain sees the end of the reference reset a few reference
  // cycles late, and until then the reference registers end with PSLVERR.
  h.run(100);
  if (configure) configure();
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", (unsigned long long)value);
  return text;
}

bool wait_running(Harness &h, uint64_t limit = 4000) {
  bool ok = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, limit,
                        "start-up with the fence open");
  if (ok && h.measured_skew() != h.options.skew)
    h.fail("core 1 left reset " + std::to_string(h.measured_skew()) + " cycles after core 0, the skew is " +
           std::to_string(h.options.skew));
  if (ok) {
    uint64_t status = h.fault_status();
    if (status) {
      h.fail("fault status " + hex64(status) + " after start-up");
      h.apb_write(reg::FCU_STATUS_LO, uint32_t(status));
      h.apb_write(reg::FCU_STATUS_HI, uint32_t(status >> 32));
    }
  }
  return ok;
}

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

void set_reaction(Harness &h, int source, Reaction reaction) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | uint32_t(reaction) << shift);
}

uint64_t flip_outside_window(Harness &h, int core, int bit) {
  h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window");
  uint64_t at = h.now() + 1;
  h.flip_output(core, bit, at);
  h.run(2);
  return at;
}

int output_bit(const std::string &name) {
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == name) return bit;
  }
  std::printf("FAIL no output field %s\n", name.c_str());
  std::exit(2);
}

// Core cycles in a number of reference cycles at a reference period
uint64_t core_cycles(uint64_t ref_cycles, uint64_t ref_period_ps = NOMINAL_REF_PS) {
  return ref_cycles * ref_period_ps / CORE_PERIOD_PS;
}

// Checks the reaction of one source that has just been raised. Fail-stop
// also stops the pins and holds the cores in reset.
void check_reaction(Harness &h, int source, Reaction reaction) {
  uint64_t status = h.fault_status();
  std::string name = source_name(source);
  if (!(status >> source & 1)) h.fail(name + " not in FCU_STATUS (" + hex64(status) + ")");
  if (status & ~(1ull << source)) h.fail("sources other than " + name + " raised: " + hex64(status));
  bool fs = h.failstop();
  switch (reaction) {
    case REACT_LOG:
      if (h.irq() || h.nmi() || fs) h.fail(name + " with reaction log drove o_irq, o_nmi or fail-stop");
      break;
    case REACT_IRQ:
      if (!h.irq() || h.nmi() || fs) h.fail(name + " with reaction interrupt: o_irq " + std::to_string(h.irq()) +
                                           ", o_nmi " + std::to_string(h.nmi()) + ", fail-stop " +
                                           std::to_string(fs));
      break;
    case REACT_NMI:
      if (!h.nmi() || fs) h.fail(name + " with reaction NMI: o_nmi " + std::to_string(h.nmi()) + ", fail-stop " +
                                 std::to_string(fs));
      break;
    case REACT_FAILSTOP: {
      if (!fs) h.fail(name + " with reaction fail-stop did not fail-stop");
      if (!h.nmi()) h.fail("o_nmi low after fail-stop");
      if (h.pins_toggling(8)) h.fail("fail-safe pins still toggle after fail-stop");
      if (!h.core(0).in_reset() || !h.core(1).in_reset()) h.fail("cores not held in reset after fail-stop");
      if (!(read_reg(h, reg::STATUS) & reg::STATUS_FAILSTOP)) h.fail("STATUS.FAILSTOP clear after fail-stop");
      break;
    }
    default: break;
  }
}

// Program in lockstep with the ideal run as reference. The body runs once
// the fence is open, and the run is finished unless it ended in fail-stop.
void checked_run(const Options &o, int argc, char **argv, Failures &failures, const ProgramConfig &program,
                 const std::function<void(Harness &)> &configure, const std::function<void(Harness &)> &body,
                 bool expect_clean) {
  std::vector<IrqPulse> irqs = held_irqs(program);
  Expected expected          = ideal_run(program, irqs, failures);
  Options nominal            = o;
  nominal.ref_period         = NOMINAL_REF_PS;
  Harness h(nominal, program, system_config(o), argc, argv);
  for (const auto &p : irqs) h.add_irq({p.cycle + 400, p.line, p.length});
  power_up(h, [&] {
    if (configure) configure(h);
  });
  if (wait_running(h)) {
    body(h);
    if (!h.failstop() && !h.failed()) {
      h.finish(expected, expect_clean);
      if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of the run");
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Clock monitor
// ----------------------------------------------------------------------------
// The clock monitor runs at the nominal reference period for two windows,
// then the reference period of the option gives a core count per window.
// A count outside [CLKMON_LOW, CLKMON_HIGH] must raise CLKMON with its
// reaction: fail-stop by default for a fast core, interrupt as configured for
// a slow one.
void test_clkmon(const Options &o, int argc, char **argv, Failures &failures) {
  constexpr uint32_t window = 500, low = 4000, high = 4500;
  uint64_t count = core_cycles(window, o.ref_period);
  bool     fast  = count > high;
  bool     slow  = count < low;
  Reaction reaction = slow ? REACT_IRQ : REACT_FAILSTOP;
  std::printf("reference period %llu ps, %llu core cycles per window of %u, window [%u, %u]\n",
              (unsigned long long)o.ref_period, (unsigned long long)count, window, low, high);

  checked_run(o, argc, argv, failures, workload(o), [&](Harness &h) {
    if (slow) set_reaction(h, SRC_CLKMON, reaction);
    h.apb_write(reg::CLKMON_CTRL, 1);
  }, [&](Harness &h) {
    h.run(core_cycles(3 * window));
    uint32_t nominal = read_reg(h, reg::CLKMON_COUNT);
    std::printf("CLKMON_COUNT at the nominal period: %u\n", nominal);
    if (nominal + 5 < core_cycles(window) || nominal > core_cycles(window) + 5)
      h.fail("CLKMON_COUNT " + std::to_string(nominal) + " at the nominal period, expected about " +
             std::to_string(core_cycles(window)));
    if (h.fault_status()) h.fail("fault raised at the nominal reference period");

    h.set_ref_period(o.ref_period);
    uint64_t changed = h.now();
    uint64_t limit   = 3 * core_cycles(window, o.ref_period) + 200;
    if (!fast && !slow) {
      h.run(limit);
      uint32_t seen = read_reg(h, reg::CLKMON_COUNT);
      std::printf("CLKMON_COUNT at %llu ps: %u\n", (unsigned long long)o.ref_period, seen);
      if (seen + 5 < count || seen > count + 5)
        h.fail("CLKMON_COUNT " + std::to_string(seen) + ", expected about " + std::to_string(count));
      if (h.fault_status()) h.fail("fault raised with the core clock inside its window");
      h.set_ref_period(NOMINAL_REF_PS);
      return;
    }
    bool raised = h.run_until([&] {
      return h.failstop() || (reaction == REACT_IRQ ? h.irq() : h.nmi());
    }, limit, "the clock monitor reaction");
    std::printf("clock monitor reacted %llu cycles after the period change\n",
                (unsigned long long)(h.now() - changed));
    // The window that raised it straddles the change, so the next is read.
    h.run(core_cycles(window, o.ref_period) + 100);
    uint32_t seen = read_reg(h, reg::CLKMON_COUNT);
    std::printf("CLKMON_COUNT %u\n", seen);
    if (raised) check_reaction(h, SRC_CLKMON, reaction);
    if (raised && (seen + 5 < count || seen > count + 5))
      h.fail("CLKMON_COUNT " + std::to_string(seen) + " after the change, expected about " + std::to_string(count));

    // Interrupt reaction: back to nominal, clear, and finish the program
    h.set_ref_period(NOMINAL_REF_PS);
    if (reaction == REACT_IRQ) {
      h.apb_write(reg::CLKMON_CTRL, 0);
      h.run(core_cycles(2 * window));
      h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_CLKMON);
      h.run(20);
      if (h.irq()) h.fail("o_irq still high after CLKMON was cleared");
      if (h.fault_status()) h.fail("fault status not clear after CLKMON was cleared");
    }
  }, !fast && !slow);
}

// A stopped reference clock must raise REF_STOP within 64 core cycles of
// the stop, plus the fault path, and fail-stop by default.
void test_ref_stop(const Options &o, int argc, char **argv, Failures &failures) {
  checked_run(o, argc, argv, failures, workload(o), [](Harness &h) { h.apb_write(reg::CLKMON_CTRL, 1); },
              [&](Harness &h) {
                h.run(3000 + o.seed % 500);
                if (h.fault_status()) h.fail("fault raised before the reference clock stopped");
                h.stop_ref_clock(true);
                uint64_t last_edge = h.last_ref_edge_cycle();
                uint64_t limit     = 64 + 64;
                bool     stopped   = h.run_until([&] { return h.failstop(); }, limit, "fail-stop for REF_STOP");
                uint64_t latency   = h.now() - last_edge;
                std::printf("reference clock stopped after cycle %llu, fail-stop %llu cycles later\n",
                            (unsigned long long)last_edge, (unsigned long long)latency);
                if (stopped && latency < 64) h.fail("REF_STOP fail-stop " + std::to_string(latency) +
                                                    " cycles after the last reference edge, before 64");
                h.run(50);
                if (stopped) check_reaction(h, SRC_REF_STOP, REACT_FAILSTOP);
                h.stop_ref_clock(false);
                h.run(400);
                if (stopped && !h.failstop()) h.fail("fail-stop left after the reference clock restarted");
              },
              false);
}

// ----------------------------------------------------------------------------
// Watchdog
// ----------------------------------------------------------------------------
constexpr uint32_t WDT_MIN = 200;
constexpr uint32_t WDT_MAX = 800;
constexpr uint32_t WDT_KEY = 0xc0de;

void arm_watchdog(Harness &h) {
  h.apb_write(reg::WDT_WINDOW_MIN, WDT_MIN);
  h.apb_write(reg::WDT_WINDOW_MAX, WDT_MAX);
  h.apb_write(reg::WDT_CTRL, 1);
}

// One kick inside the window, then the case of the test
void watchdog_run(const Options &o, int argc, char **argv, Failures &failures, Reaction reaction,
                  const std::function<void(Harness &)> &violate) {
  RegisterModel defaults;
  checked_run(o, argc, argv, failures, workload(o), [&](Harness &h) {
    if (reaction != defaults.reaction(SRC_WDT)) set_reaction(h, SRC_WDT, reaction);
    arm_watchdog(h);
  }, [&](Harness &h) {
    h.run(core_cycles((WDT_MIN + WDT_MAX) / 2));
    h.apb_write(reg::WDT_KICK, WDT_KEY);
    h.run(core_cycles(WDT_MIN / 4));
    if (h.fault_status()) h.fail("watchdog fault after a kick inside the window");
    violate(h);
    h.run(50);
    if (!h.failed()) check_reaction(h, SRC_WDT, reaction);
    if (reaction != REACT_FAILSTOP) {
      h.apb_write(reg::WDT_CTRL, 0);
      h.run(core_cycles(32));
      h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_WDT);
      h.run(20);
      if (h.irq() || h.nmi()) h.fail("o_irq or o_nmi still high after WDT was cleared");
    }
  }, false);
}

// Kick a quarter of WDT_WINDOW_MIN after the last one: NMI by default
void test_wdt_early(const Options &o, int argc, char **argv, Failures &failures) {
  watchdog_run(o, argc, argv, failures, REACT_NMI, [](Harness &h) {
    uint64_t kick = h.now();
    h.apb_write(reg::WDT_KICK, WDT_KEY);
    h.run_until([&] { return h.nmi(); }, core_cycles(64), "the reaction to an early kick");
    std::printf("early kick: NMI %llu cycles after the kick\n", (unsigned long long)(h.now() - kick));
  });
}

// No kick until WDT_WINDOW_MAX has passed, then a late one: the window runs
// out before the kick, with fail-stop as configured.
void test_wdt_late(const Options &o, int argc, char **argv, Failures &failures) {
  watchdog_run(o, argc, argv, failures, REACT_FAILSTOP, [](Harness &h) {
    uint64_t last_kick = h.now() - core_cycles(WDT_MIN / 4);
    uint64_t expiry    = last_kick + core_cycles(WDT_MAX);
    uint64_t margin    = core_cycles(12);
    h.run(expiry - margin - h.now());
    if (h.failstop() || h.fault_status()) h.fail("watchdog fired before WDT_WINDOW_MAX ran out");
    bool fired = h.run_until([&] { return h.failstop(); }, 2 * margin + 100, "the end of the watchdog window");
    std::printf("late kick: window ran out %lld cycles from the expected cycle\n",
                (long long)h.now() - (long long)expiry);
    h.apb_write(reg::WDT_KICK, WDT_KEY);
    if (fired && !h.failstop()) h.fail("a late kick cleared fail-stop");
  });
}

// No kick after the enable at all: interrupt as configured
void test_wdt_missing(const Options &o, int argc, char **argv, Failures &failures) {
  uint64_t enabled = 0;
  checked_run(o, argc, argv, failures, workload(o), [&](Harness &h) {
    set_reaction(h, SRC_WDT, REACT_IRQ);
    arm_watchdog(h);
    enabled = h.now();
  }, [&](Harness &h) {
    uint64_t expiry = enabled + core_cycles(WDT_MAX);
    h.run(expiry - core_cycles(12) - h.now());
    if (h.fault_status()) h.fail("watchdog fired before WDT_WINDOW_MAX ran out");
    bool fired = h.run_until([&] { return h.irq(); }, core_cycles(24) + 100, "the end of the watchdog window");
    std::printf("missing kick: window ran out %lld cycles from the expected cycle\n",
                (long long)h.now() - (long long)expiry);
    h.run(50);
    if (fired) check_reaction(h, SRC_WDT, REACT_IRQ);
    h.apb_write(reg::WDT_CTRL, 0);
    h.run(core_cycles(32));
    h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_WDT);
    h.run(20);
    if (h.irq()) h.fail("o_irq still high after WDT was cleared");
  }, false);
}

// A value other than the key written to WDT_KICK inside the window
void test_wdt_key(const Options &o, int argc, char **argv, Failures &failures) {
  watchdog_run(o, argc, argv, failures, REACT_NMI, [](Harness &h) {
    h.run(core_cycles(WDT_MIN + 20));
    if (h.fault_status()) h.fail("watchdog fired inside the window");
    h.apb_write(reg::WDT_KICK, WDT_KEY ^ 1);
    h.run_until([&] { return h.nmi(); }, core_cycles(64), "the reaction to a wrong key");
  });
}

// ----------------------------------------------------------------------------
// Resets of one domain, with accesses in the first cycle after
// ----------------------------------------------------------------------------
// Both the program model's TCM request and one presented by the harness from
// the first cycle after a core-domain reset must wait for the TCM
// initialization of 2,048 cycles.
struct TcmWatch {
  uint64_t reset_end     = 0;
  uint64_t first_accept  = 0;
  uint64_t accepts       = 0;
  bool     armed         = false;
  bool     core_reset    = false;
};

void watch_tcm(Harness &h, TcmWatch &watch) {
  h.set_observer([&h, &watch] {
    const RecoveryProbe &p = h.probe();
    if (!p.core_in[0].rst_n) watch.core_reset = true;
    for (int c = 0; c < 2; ++c) {
      if (!p.core_out[c].tcm_req || !p.core_in[c].tcm_ready) continue;
      watch.accepts++;
      if (watch.armed && !watch.first_accept) watch.first_accept = p.cycle;
    }
  });
}

CoreOut tcm_read_request() {
  CoreOut r;
  r.tcm_req  = true;
  r.tcm_we   = false;
  r.tcm_addr = 0x155;
  return r;
}

// Ends a core-domain reset with an APB read and a TCM request in the first
// cycle, and restarts the program from its start.
void end_core_reset(Harness &h, TcmWatch &watch, uint32_t addr) {
  h.reset_system_space();
  // The skew in force changes at the start-up restart, and a request that
  // core 1 drives on other cycles than core 0 is a mismatch, so the harness
  // presents its own request only at skew 0.
  if (h.options.skew == 0) h.present_tcm(tcm_read_request(), h.now(), h.now() + 16, 0);
  watch.reset_end    = h.now();
  watch.first_accept = 0;
  watch.armed        = true;
  h.set_core_reset(false);
  h.regs().reset();
  h.release().reset();
  h.clear_checkpoint();
  h.apb_read(addr);
}

void check_tcm_init(Harness &h, TcmWatch &watch) {
  h.run_until([&] { return watch.first_accept != 0; }, 6000, "the first TCM transfer after the reset");
  uint64_t wait = watch.first_accept - watch.reset_end;
  std::printf("first TCM transfer %llu cycles after the reset ended\n", (unsigned long long)wait);
  if (watch.first_accept && wait < 2048)
    h.fail("TCM transfer accepted " + std::to_string(wait) + " cycles after the reset, during the initialization");
  watch.armed = false;
}

void reset_run(const Options &o, int argc, char **argv, Failures &failures,
               const std::function<void(Harness &, TcmWatch &)> &mid) {
  ProgramConfig program = workload(o);
  Expected expected     = ideal_run(program, {}, failures);
  Harness h(o, program, system_config(o), argc, argv);
  TcmWatch watch;
  watch_tcm(h, watch);
  power_up(h, [&] {
    h.apb_write(reg::EPOCH_TIMER, 15000);
    h.apb_write(reg::WDT_WINDOW_MAX, 0x123456);
    h.apb_write(reg::CLKMON_WINDOW, 600);
  });
  if (wait_running(h)) {
    h.run(2000 + o.seed * 731 % 3000);
    mid(h, watch);
    if (!h.failstop()) h.finish(expected, true);
  }
  h.set_observer({});
  h.check_no_corruption();
  adopt(h, failures);
}

// Block reset: both domains, the reference domain released 10 cycles first
void test_reset_block(const Options &o, int argc, char **argv, Failures &failures) {
  reset_run(o, argc, argv, failures, [](Harness &h, TcmWatch &watch) {
    h.set_core_reset(true);
    h.set_ref_reset(true);
    h.run(140);
    h.set_ref_reset(false);
    h.run(10);
    end_core_reset(h, watch, reg::EPOCH_TIMER);

    // The reference domain may still be seen in reset, so PSLVERR is allowed.
    ApbResult ref = h.apb_read(reg::WDT_WINDOW_MAX, false);
    if (!ref.slverr && ref.data != 0xffffff)
      h.fail("WDT_WINDOW_MAX reads " + hex64(ref.data) + " after a block reset, reset value 0x00ffffff");
    h.apb_read(reg::CLKMON_WINDOW);
    configure_skew(h);
    if (read_reg(h, reg::EPOCH_COUNT) != 0) h.fail("EPOCH_COUNT not zero after the block reset");
    if (!wait_running(h)) return;
    check_tcm_init(h, watch);
    h.apb_read(reg::WDT_WINDOW_MAX);
  });
}

// Core domain alone: registers to reset values, the watchdog disarmed, and
// no REF_RST because the reference domain kept running
void test_reset_core_first(const Options &o, int argc, char **argv, Failures &failures) {
  reset_run(o, argc, argv, failures, [](Harness &h, TcmWatch &watch) {
    h.apb_write(reg::WDT_WINDOW_MAX, 300);
    h.apb_write(reg::WDT_CTRL, 1);
    h.run(core_cycles(100));
    h.apb_write(reg::WDT_KICK, WDT_KEY);

    h.set_core_reset(true);
    h.run(20);
    end_core_reset(h, watch, reg::WDT_CTRL);
    h.apb_read(reg::EPOCH_TIMER);
    h.apb_read(reg::WDT_WINDOW_MAX);
    configure_skew(h);
    if (!wait_running(h)) return;
    check_tcm_init(h, watch);

    // Twice the old window with no kick
    h.run(core_cycles(600));
    if (uint64_t status = h.fault_status())
      h.fail("fault status " + hex64(status) + " after a core-domain reset, the watchdog must be disarmed");
  });
}

// Reference domain alone: the core domain runs on, PSLVERR during the reset,
// and the configuration reloaded from the first access that completes
void test_reset_ref_first(const Options &o, int argc, char **argv, Failures &failures) {
  reset_run(o, argc, argv, failures, [](Harness &h, TcmWatch &watch) {
    uint64_t pc      = h.core(0).pc();
    uint64_t accepts = watch.accepts;
    watch.core_reset = false;
    h.set_ref_reset(true);
    h.regs().ref_in_reset = true;
    h.run(160);
    h.apb_read(reg::CLKMON_WINDOW);
    h.set_ref_reset(false);

    // First cycle after: PSLVERR while the reset is still seen, or the
    // configured value, never the reset value
    ApbResult first = h.apb_read(reg::WDT_WINDOW_MAX, false);
    std::printf("WDT_WINDOW_MAX in the first cycle after the reference reset: 0x%08x%s\n", first.data,
                first.slverr ? " PSLVERR" : "");
    if (!first.slverr && first.data != 0x123456)
      h.fail("WDT_WINDOW_MAX reads " + hex64(first.data) + " right after the reference reset, configured 0x123456");
    h.run(200);
    if (h.core(0).pc() == pc || watch.accepts == accepts)
      h.fail("core 0 made no TCM transfer across a reference-domain reset");
    if (watch.core_reset || h.failstop()) h.fail("core domain stopped by a reference-domain reset");

    h.regs().ref_in_reset = false;
    h.apb_read(reg::WDT_WINDOW_MAX);
    h.apb_read(reg::CLKMON_WINDOW);
    uint64_t status = h.fault_status();
    if (!(status >> SRC_REF_RST & 1)) h.fail("REF_RST not raised by a reference-domain reset");
    if (status & ~(1ull << SRC_REF_RST)) h.fail("sources other than REF_RST raised: " + hex64(status));
    if (!h.irq()) h.fail("o_irq low with REF_RST set");
    h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_REF_RST);
    h.run(20);
    if (h.irq() || h.fault_status()) h.fail("REF_RST or o_irq left after the clear");
  });
}

// ----------------------------------------------------------------------------
// Rollback of a gathered store burst held at the high-water mark
// ----------------------------------------------------------------------------
// A low burst mark holds a write address while the epoch closes, so the
// cores halt with a gathered burst executed but not accepted and save it.
// Burst stores of the program are narrow, WRAP or FIXED, so an INCR burst
// of full words and more than one beat comes from the gather buffer. A flip
// just after the resume rolls back to that checkpoint, and the restored
// cores must issue the burst again.
void test_rollback_held_burst(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.tcm_16ths     = 2;
  p.store_pm      = 400;
  p.load_pm       = 50;
  p.device_pm     = 0;
  // Burst stores keep the core's write queue full, so that an address is
  // still presented when the hold and the halt come.
  p.bstore_pm     = 100;
  std::vector<IrqPulse> irqs = held_irqs(p);
  Expected expected          = ideal_run(p, irqs, failures);
  Harness h(o, p, system_config(o), argc, argv);
  for (const auto &q : irqs) h.add_irq({q.cycle + 400, q.line, q.length});
  power_up(h, [&] {
    h.apb_write(reg::EPOCH_TIMER, 200000);
    h.apb_write(reg::CBUF_HW, (64u << 16) | 3);
  });

  bool placed = false;
  AxiAx held;
  if (wait_running(h)) {
    for (int attempt = 0; attempt < 60 && !placed && !h.failed(); ++attempt) {
      uint32_t cbuf_closes = read_reg(h, reg::CLOSE_COUNT + 4);
      // Core 0 halted by a close with its write address still waiting
      if (!h.run_until([&] {
            const RecoveryProbe &s = h.probe();
            const AxiAx &aw        = s.core_out[0].aw;
            bool         gathered  = aw.burst == BURST_INCR && aw.size == 3 && aw.len > 0;
            return s.core_in[0].halt_req && h.core(0).halted() && s.core_out[0].aw_valid &&
                   !s.core_in[0].aw_ready && decode_target(aw.addr) == Target::MEMORY && gathered;
          }, 60000, "a halt with a gathered burst held"))
        break;
      held            = h.probe().core_out[0].aw;
      uint64_t before = h.commits();
      if (!h.run_until([&] { return h.commits() > before; }, 20000, "the commit of the close")) break;
      if (read_reg(h, reg::CLOSE_COUNT + 4) == cbuf_closes) continue;
      if (!h.run_until([&] { return !h.core(0).halted(); }, 2000, "the resume after the commit")) break;
      placed = true;
    }
  }
  if (placed) {
    std::printf("write address 0x%llx (%u beats) held at the close, flip after the resume at cycle %llu\n",
                (unsigned long long)held.addr, held.len + 1u, (unsigned long long)h.now());
    flip_outside_window(h, 1, output_bit("axi.ar[20]"));

    // The restored core presents the held burst again.
    bool reissued = false;
    uint64_t restores = h.restores_checked();
    h.run_until([&] {
      const RecoveryProbe &s = h.probe();
      if (h.restores_checked() > restores && s.core_out[0].aw_valid && s.core_out[0].aw == held) reissued = true;
      return reissued || h.failstop();
    }, 20000, "the held burst issued again after the restore");
    if (reissued) std::printf("held burst presented again at cycle %llu\n", (unsigned long long)h.now());

    // Default marks for the rest of the program, which is then much shorter
    h.apb_write(reg::CBUF_HW, RegisterModel().value(reg::CBUF_HW));
    h.run(3000);
    uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
    if (recoveries != 1) h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected 1");
    if (h.failstop()) h.fail("fail-stop after a single transient");
    if (!h.failed()) h.finish(expected, false);
  } else if (!h.failed()) {
    h.fail("no close with a write address held at the high-water mark");
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Released bursts that overlap under different IDs
// ----------------------------------------------------------------------------
// Bursts go to a 2 KiB span with rotating IDs and the memory answers B late.
// A released burst must not be presented on port 0 while an older
// overlapping burst of another ID still waits for its B.
// Bytes that two bursts address in common, beat by beat
bool bursts_overlap(const AxiAx &a, const AxiAx &b) {
  for (int i = 0; i <= a.len; ++i) {
    uint64_t a0 = beat_address(a, i), a1 = (a0 & ~((1ull << a.size) - 1)) + (1ull << a.size) - 1;
    for (int k = 0; k <= b.len; ++k) {
      uint64_t b0 = beat_address(b, k), b1 = (b0 & ~((1ull << b.size) - 1)) + (1ull << b.size) - 1;
      if (ranges_overlap(a0, a1, b0, b1)) return true;
    }
  }
  return false;
}

void test_release_overlap(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.tcm_16ths     = 4;
  p.load_pm       = 150;
  p.store_pm      = 300;
  p.store_span    = 0x800;
  p.load_span     = 0x800;
  p.bstore_pm     = 40;
  SubordinateConfig slow = system_config(o);
  slow.write_latency     = 120;

  std::vector<IrqPulse> irqs = held_irqs(p);
  Expected expected          = ideal_run(p, irqs, failures);
  Harness h(o, p, slow, argc, argv);
  for (const auto &q : irqs) h.add_irq({q.cycle + 400, q.line, q.length});

  struct Burst {
    AxiAx    ax;
    uint64_t aw_cycle, b_cycle;
  };
  std::vector<Burst> bursts;
  bool     presented = false;
  uint64_t checked = 0, close_calls = 0, violations = 0;
  h.set_observer([&] {
    const AxiReq &req = h.system_request(0);
    const AxiRsp &rsp = h.system_response(0);
    uint64_t now      = h.now() - 1;
    if (req.aw_valid && !presented) {
      checked++;
      for (const auto &b : bursts) {
        if (b.ax.id == req.aw.id || !bursts_overlap(req.aw, b.ax)) continue;
        if (b.b_cycle == 0 && violations++ < 4) {
          h.fail("burst " + to_string(req.aw) + " presented while " + to_string(b.ax) + ", accepted at cycle " +
                 std::to_string(b.aw_cycle) + ", overlaps it and waits for its B");
        } else if (b.b_cycle && now - b.b_cycle <= 4) {
          close_calls++;
        }
      }
    }
    presented = req.aw_valid && !rsp.aw_ready;
    if (req.aw_valid && rsp.aw_ready) {
      bursts.push_back({req.aw, now, 0});
    }
    if (rsp.b_valid && req.b_ready)
      for (auto &b : bursts)
        if (b.ax.id == rsp.b_id && b.b_cycle == 0) {
          b.b_cycle = now ? now : 1;
          break;
        }
    while (bursts.size() > 64 && bursts.front().b_cycle) bursts.erase(bursts.begin());
  });

  power_up(h);
  if (wait_running(h)) h.finish(expected, true);
  h.set_observer({});
  std::printf("%llu released bursts checked, %llu presented within 4 cycles of an overlapping B of another ID\n",
              (unsigned long long)checked, (unsigned long long)close_calls);
  if (close_calls == 0) h.fail("no released burst waited for an overlapping burst of another ID");
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Debug requests
// ----------------------------------------------------------------------------
constexpr uint64_t HELD = ~0ull >> 2;

ProgramConfig debug_program(const Options &o) {
  ProgramConfig p = workload(o);
  p.debug_words   = true;
  return p;
}

// The ideal run with the interrupt lines and one held debug request at a
// fraction of its length. The handlers write constants, so the images do
// not depend on when they run.
struct DebugReference {
  std::vector<IrqPulse> irqs;
  uint64_t length = 0;
  Expected expected;
};

DebugReference debug_reference(const ProgramConfig &p, Failures &failures) {
  DebugReference r;
  r.irqs = held_irqs(p);
  RigConfig rig;
  rig.program               = p;
  rig.system.memory_latency = 1;
  rig.system.device_latency = 1;
  rig.system.write_latency  = 1;
  rig.irqs                  = r.irqs;
  {
    DirectRig plain(rig);
    plain.run();
    r.length = plain.core().cycles();
  }
  rig.debug = {{r.length * 45 / 100, 0, HELD}};
  DirectRig run(rig);
  std::string error = run.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  if (run.core().debug_count() != 1) failures.push_back("reference run took the debug request " +
                                                        std::to_string(run.core().debug_count()) + " times");
  r.expected = run.expected();
  return r;
}

void check_debug_count(Harness &h, uint64_t want) {
  for (int c = 0; c < 2; ++c)
    if (h.core(c).debug_count() != want)
      h.fail("core " + std::to_string(c) + " ran the debug handler " + std::to_string(h.core(c).debug_count()) +
             " times, expected " + std::to_string(want));
}

// Lockstep run with a debug request raised by the body
void debug_run(const Options &o, int argc, char **argv, Failures &failures,
               const std::function<void(Harness &, Failures &)> &body, uint32_t epoch_timer = 0,
               uint32_t recoveries = 0) {
  ProgramConfig  p   = debug_program(o);
  DebugReference ref = debug_reference(p, failures);
  Harness h(o, p, system_config(o), argc, argv);
  for (const auto &q : ref.irqs) h.add_irq({q.cycle + 400, q.line, q.length});
  h.check_lines(true);
  power_up(h, [&] {
    if (epoch_timer) h.apb_write(reg::EPOCH_TIMER, epoch_timer);
  });
  if (wait_running(h)) {
    body(h, failures);
    if (!h.failstop()) {
      h.finish(ref.expected, recoveries == 0);
      uint32_t seen = read_reg(h, reg::RECOVERY_COUNT);
      if (seen != recoveries)
        h.fail("RECOVERY_COUNT " + std::to_string(seen) + ", expected " + std::to_string(recoveries));
      check_debug_count(h, 1);
      if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of the run");
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// Debug request in mid-traffic. Core 1's own request line is raised first
// and must be ignored in lock mode.
void test_debug_mid(const Options &o, int argc, char **argv, Failures &failures) {
  debug_run(o, argc, argv, failures, [](Harness &h, Failures &) {
    h.run(2000);
    h.set_core_debug(1, true);
    h.run(3000);
    h.set_core_debug(1, false);
    if (h.core(0).debug_count() || h.core(1).debug_count())
      h.fail("core 1's debug request line was taken in lock mode");
    h.run(1000 + h.options.seed % 1000);
    h.add_debug({h.now(), 0, HELD});
    h.run_until([&] { return h.core(0).debug_count() > 0; }, 20000, "the debug handler");
    std::printf("debug handler ran at cycle %llu\n", (unsigned long long)h.now());
  });
}

// Debug request raised while both cores are halted by an epoch close. A
// halted core takes nothing, so the handler starts after the resume.
void test_debug_close(const Options &o, int argc, char **argv, Failures &failures) {
  debug_run(o, argc, argv, failures, [](Harness &h, Failures &) {
    h.run(1500);
    if (!h.run_until([&] {
          return h.probe().core_in[0].halt_req && h.core(0).halted() && h.core(1).halted() &&
                 !h.core(0).in_reset();
        }, 30000, "an epoch close with both cores halted"))
      return;
    uint64_t commits = h.commits();
    h.add_debug({h.now(), 0, HELD});
    bool early = false;
    h.run_until([&] {
      if (h.core(0).halted() && h.core(0).state(CoreModel::IRQ_ACTIVE) == CoreModel::DEBUG_ACTIVE) early = true;
      return h.core(0).debug_count() > 0;
    }, 20000, "the debug handler after the close");
    std::printf("debug request raised in a close, handler done at cycle %llu\n", (unsigned long long)h.now());
    if (early) h.fail("debug handler entered while the core was halted");
    if (h.commits() == commits) h.fail("debug handler ran before the close committed");
  }, 6000);
}

// Debug request raised during a recovery. With no non-idempotent access to
// repeat, the hold lines fall once the cores are resumed, so the request is
// taken before the next commit.
void test_debug_recovery(const Options &o, int argc, char **argv, Failures &failures) {
  debug_run(o, argc, argv, failures, [](Harness &h, Failures &) {
    h.run(3000 + h.options.seed % 1000);
    flip_outside_window(h, 1, output_bit("axi.ar[20]"));
    if (!h.run_until([&] { return h.core(1).in_reset() || h.failstop(); }, 3000, "the reset of the recovery")) return;
    uint64_t commits = h.commits();
    h.add_debug({h.now(), 0, HELD});
    uint64_t taken = 0, taken_commits = 0;
    h.run_until([&] {
      if (!taken && h.core(0).state(CoreModel::IRQ_ACTIVE) == CoreModel::DEBUG_ACTIVE) {
        taken         = h.now();
        taken_commits = h.commits();
      }
      return h.core(0).debug_count() > 0 || h.failstop();
    }, 30000, "the debug handler after the recovery");
    std::printf("debug request raised in a recovery at commit %llu, taken at cycle %llu after commit %llu\n",
                (unsigned long long)commits, (unsigned long long)taken, (unsigned long long)taken_commits);
    if (!taken) h.fail("debug request raised in a recovery never taken");
    if (taken && taken_commits != commits) h.fail("debug request waited for the commit after the recovery");
    if (h.lines().holdoffs() == 0) h.fail("no recovery hold-off seen on the lines");
  }, 4000, 1);
}

// Split mode: each core takes its own request line alone.
ProgramConfig split_program(const Options &o) {
  ProgramConfig p = workload(o);
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  return p;
}

bool enter_split(Harness &h) {
  h.expect_split_entry();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  if (!h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) return false;
  h.set_split(true);
  return true;
}

bool enter_lock(Harness &h) {
  uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
  h.set_capture_core(0);
  h.apb_write(reg::CTRL, ctrl);
  if (!h.run_until([&] { return h.core(1).in_reset(); }, 20000, "the lock-entry reset")) return false;
  h.set_split(false);
  return h.run_until([&] {
    return !h.core(0).in_reset() && !h.core(0).halted() && h.fence_open() &&
           !(read_reg(h, reg::STATUS) & reg::STATUS_MODE);
  }, 20000, "lock mode with the fence open");
}

size_t wrong_loads(const CoreModel &core, const Expected &expected) {
  size_t wrong = 0;
  for (const auto &l : core.loads()) {
    auto it = expected.loads.find(l.pc);
    if (it == expected.loads.end() || it->second != l.value) wrong++;
  }
  return wrong + (core.loads().size() < expected.loads.size() ? 1 : 0);
}

void test_debug_split(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p   = split_program(o);
  p.ops             = o.cycles ? uint32_t(o.cycles) : 10000;
  Expected expected = ideal_run(p, {}, failures);
  Harness h(o, p, system_config(o), argc, argv);
  h.check_lines(true);
  power_up(h);
  if (wait_running(h)) {
    h.run(1500);
    if (enter_split(h)) {
      if (h.lines().clear_windows() != 1)
        h.fail(std::to_string(h.lines().clear_windows()) + " lock-exit clear windows seen on the lines, expected 1");
      h.run(500);
      for (int c = 0; c < 2 && !h.failed(); ++c) {
        h.set_core_debug(c, true);
        h.run_until([&] { return h.core(c).debug_count() > 0; }, 20000,
                    "the debug handler of core " + std::to_string(c));
        h.run(2000);
        h.set_core_debug(c, false);
        for (int k = 0; k < 2; ++k)
          if (h.core(k).debug_count() != uint64_t(k <= c))
            h.fail("core " + std::to_string(k) + " ran its debug handler " + std::to_string(h.core(k).debug_count()) +
                   " times after core " + std::to_string(c) + "'s request alone");
      }
      h.run_until([&] { return (h.core(0).finished() && h.core(1).finished()) || h.failstop(); },
                  40 * expected.cycles + 200000, "the end of the program on both cores");
      h.run(500);
      for (int c = 0; c < 2; ++c)
        if (size_t wrong = wrong_loads(h.core(c), expected))
          h.fail("core " + std::to_string(c) + ": " + std::to_string(wrong) + " loads differ from the reference");
      if (!h.space().memory.differences(expected.memory).empty()) h.fail("port 0 memory differs from the reference");
      if (!h.split_space().memory.differences(expected.memory).empty())
        h.fail("port 1 memory differs from the reference");
      if (h.failstop()) h.fail("fail-stop in split mode");
      if (enter_lock(h)) h.finish(expected, true);
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct Registrar {
  Registrar() {
    auto &r                   = test_registry();
    r["clkmon"]               = test_clkmon;
    r["ref_stop"]             = test_ref_stop;
    r["wdt_early"]            = test_wdt_early;
    r["wdt_late"]             = test_wdt_late;
    r["wdt_missing"]          = test_wdt_missing;
    r["wdt_key"]              = test_wdt_key;
    r["reset_block"]          = test_reset_block;
    r["reset_core_first"]     = test_reset_core_first;
    r["reset_ref_first"]      = test_reset_ref_first;
    r["rollback_held_burst"]  = test_rollback_held_burst;
    r["release_overlap"]      = test_release_overlap;
    r["debug_mid"]            = test_debug_mid;
    r["debug_close"]          = test_debug_close;
    r["debug_recovery"]       = test_debug_recovery;
    r["debug_split"]          = test_debug_split;
  }
} registrar;

}  // namespace
