// ============================================================================
// tests.cpp  Top-level tests and the harness entry point
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// ----------------------------------------------------------------------------
// Bit of a named output field in core_out_t
// ----------------------------------------------------------------------------
int output_bit(const std::string &name) {
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == name) return bit;
  }
  std::printf("FAIL no output field %s\n", name.c_str());
  std::exit(2);
}

// ----------------------------------------------------------------------------
// Set-up shared by the tests
// ----------------------------------------------------------------------------
ProgramConfig workload(const Options &o) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : 20000;
  p.ready_drop_pm = uint32_t(o.core_backpressure * 1000 + 0.5);
  if (o.tcm_only) {
    p.tcm_16ths = 16;
    p.device_pm = 0;
  }
  return p;
}

// Interrupt lines raised at fixed fractions of the ideal run and held, so
// that both runs take every line, also after a recovery holds them off.
std::vector<IrqPulse> default_irqs(const ProgramConfig &program) {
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

// The program on an ideal memory gives the fault-free images and load data.
Expected reference_run(const ProgramConfig &program, const std::vector<IrqPulse> &irqs, Failures &failures) {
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

void configure_skew(Harness &h) {
  if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
}


// Waits until both cores run with the fence open and checks the skew.
bool wait_running(Harness &h, uint64_t limit = 4000) {
  bool ok = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, limit,
                        "start-up with the fence open");
  if (ok && h.measured_skew() != h.options.skew)
    h.fail("core 1 left reset " + std::to_string(h.measured_skew()) + " cycles after core 0, the skew is " +
           std::to_string(h.options.skew));
  if (ok) {
    uint64_t status = h.fault_status();
    if (status) {
      char text[80];
      std::snprintf(text, sizeof text, "fault status 0x%016llx after start-up", (unsigned long long)status);
      h.fail(text);
      h.apb_write(reg::FCU_STATUS_LO, uint32_t(status));
      h.apb_write(reg::FCU_STATUS_HI, uint32_t(status >> 32));
    }
  }
  return ok;
}

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

void print_closes(Harness &h) {
  static const char *causes[5] = {"timer", "commit buffer", "undo log", "software", "non-idempotent"};
  for (uint32_t c = 0; c < 5; ++c)
    std::printf("  closes by %-15s %u\n", causes[c], read_reg(h, reg::CLOSE_COUNT + 4 * c));
}

// Fault-free lockstep run of a program, judged against the reference run
void lockstep_run(const Options &o, int argc, char **argv, Failures &failures, ProgramConfig program,
                  SubordinateConfig system, const std::function<void(Harness &)> &configure = {},
                  const std::function<void(Harness &)> &during = {}, bool expect_clean = true) {
  std::vector<IrqPulse> irqs = default_irqs(program);
  Expected expected          = reference_run(program, irqs, failures);
  Harness h(o, program, system, argc, argv);
  for (const auto &p : irqs) h.add_irq({p.cycle + 400, p.line, p.length});
  power_up(h, [&] {
    if (configure) configure(h);
  });
  if (wait_running(h)) {
    if (during) during(h);
    h.finish(expected, expect_clean);
    if (expect_clean && !h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of a clean run");
  }
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// C++ self-test of the program, memory and device models
// ----------------------------------------------------------------------------
void test_model_selftest(const Options &o, int, char **, Failures &failures) {
  for (int variant = 0; variant < 3; ++variant) {
    ProgramConfig p = workload(o);
    p.ops           = 12000;
    p.seed          = o.seed + uint64_t(variant);
    if (variant > 0) {
      p.bload_pm  = 20;
      p.bstore_pm = 20;
      p.ni_pm     = 5;
      p.error_pm  = 5;
      p.flush_pm  = 5;
    }
    if (variant == 2) p.single_id = true;
    std::vector<IrqPulse> irqs = default_irqs(p);
    Expected ideal             = reference_run(p, irqs, failures);

    // Latency, backpressure, halts with save, reset and restore
    RigConfig rough;
    rough.program               = p;
    rough.program.backpressure  = true;
    rough.system.seed           = o.seed;
    rough.system.ready_chance   = 0.6;
    rough.system.valid_chance   = 0.7;
    rough.tcm_ready_chance      = 0.8;
    rough.halt_period           = 2500;
    for (const auto &q : irqs) rough.irqs.push_back({q.cycle * 2, q.line, q.length});
    DirectRig rig(rough);
    std::string error = rig.run();
    if (!error.empty()) failures.push_back("variant " + std::to_string(variant) + ": " + error);
    Expected got = rig.expected();
    size_t   bad = 0;
    for (const auto &kv : got.loads) {
      auto it = ideal.loads.find(kv.first);
      if (it == ideal.loads.end() || it->second != kv.second) bad++;
    }
    if (bad || got.loads.size() != ideal.loads.size())
      failures.push_back("variant " + std::to_string(variant) + ": " + std::to_string(bad) + " loads differ");
    if (!got.memory.differences(ideal.memory).empty()) failures.push_back("memory image differs");
    if (!got.device.differences(ideal.device).empty()) failures.push_back("device image differs");
    if (got.tcm != ideal.tcm) failures.push_back("TCM image differs");
    if (got.ni_accesses != ideal.ni_accesses) failures.push_back("non-idempotent access count differs");
    if (rig.halts() < 3) failures.push_back("fewer than 3 halts with save and restore");
    std::printf("variant %d: %zu loads, %zu memory words, %zu non-idempotent accesses, %llu halts\n", variant,
                got.loads.size(), got.memory.words().size(), got.ni_accesses, (unsigned long long)rig.halts());
  }

  // Release checker on made-up traffic: early, differing and late writes
  {
    AxiAx a;
    a.addr = MEM_BASE;
    AxiW w{1, 0xff, true};
    ReleaseChecker early;
    early.core_aw(0, a, 1, false);
    early.core_w(0, w);
    early.core_aw(1, a, 2, false);
    early.core_w(1, w);
    early.sys_aw(a, 10);
    if (early.errors().empty()) failures.push_back("release checker let a write leave before its epoch closed");

    ReleaseChecker differ;
    differ.core_aw(0, a, 1, false);
    differ.core_w(0, w);
    AxiW other = w;
    other.data = 2;
    differ.core_aw(1, a, 2, false);
    differ.core_w(1, other);
    differ.commit();
    differ.sys_aw(a, 10);
    if (differ.errors().empty()) failures.push_back("release checker let a differing write leave");

    ReleaseChecker clean;
    clean.core_aw(0, a, 1, false);
    clean.core_w(0, w);
    clean.core_aw(1, a, 2, false);
    clean.core_w(1, w);
    clean.commit();
    clean.final_check();
    if (clean.errors().empty()) failures.push_back("release checker missed a committed write that never left");
    ReleaseChecker good;
    good.core_aw(0, a, 1, false);
    good.core_w(0, w);
    good.core_aw(1, a, 2, false);
    good.core_w(1, w);
    good.commit();
    good.sys_aw(a, 10);
    good.sys_w(w, 11);
    good.final_check();
    if (!good.errors().empty()) failures.push_back("release checker: " + good.errors().front());
  }

  // Register model: locks and PSLVERR
  {
    RegisterModel regs;
    if (regs.write(reg::EPOCH_TIMER, 5, 0x3).slverr == false) failures.push_back("register model took partial strobes");
    regs.write(reg::LOCK, 1, 0xf);
    if (!regs.write(reg::SKEW, 1, 0xf).slverr) failures.push_back("register model wrote a locked field");
    if (regs.write(reg::FCU_INJECT_LO, 0, 0xf).slverr) failures.push_back("register model locked FCU with LOCK.CFG");
    if (regs.reaction(SRC_WDT) != REACT_NMI || regs.reaction(40) != REACT_IRQ)
      failures.push_back("register model default reactions wrong");
  }

  // A flip of a live state word changes the run, so the save stream carries
  // the core's future. The flip cycle was set for the larger footprint, which
  // keeps the flip inside the program's operations.
  ProgramConfig p = workload(o);
  p.ops           = 3000;
  p.bstore_pm     = 20;
  p.cold_words    = LARGE_FOOTPRINT;
  Expected ideal  = reference_run(p, {}, failures);
  int insensitive = 0;
  for (int word = 0; word < STATE_WORDS; word += 17) {
    RigConfig r;
    r.program               = p;
    r.system.memory_latency = 1;
    r.system.device_latency = 1;
    r.flip_cycle            = 4000;
    r.flip_word             = word;
    DirectRig rig(r);
    std::string error = rig.run();
    if (!error.empty()) failures.push_back("state flip run: " + error);
    Expected got = rig.expected();
    if (got.tcm == ideal.tcm && got.memory.differences(ideal.memory).empty() && got.loads == ideal.loads)
      insensitive++;
  }
  std::printf("state words sampled: %d of 16 left the run unchanged\n", insensitive);
  if (insensitive > 10) failures.push_back(std::to_string(insensitive) + " of 16 sampled state words never reach the run");
}

// ----------------------------------------------------------------------------
// Fault-free runs
// ----------------------------------------------------------------------------
void test_smoke(const Options &o, int argc, char **argv, Failures &failures) {
  lockstep_run(o, argc, argv, failures, workload(o), default_system(o));
}

void test_random(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.bload_pm      = 15;
  p.bstore_pm     = 15;
  p.flush_pm      = 5;
  p.backpressure  = true;
  if (o.errors) p.error_pm = 4;
  // Released writes to the error region raise SYS_WERR, so the run is not clean.
  lockstep_run(o, argc, argv, failures, p, default_system(o), {},
               [&](Harness &h) {
                 if (!o.errors) return;
                 h.run_until([&] { return h.core(0).finished(); }, 40 * 20000 + 400000, "the end of the program");
                 uint64_t status = h.fault_status();
                 if (!(status >> SRC_SYS_WERR & 1)) h.fail("no SYS_WERR after error responses on released writes");
                 if (status & ~(1ull << SRC_SYS_WERR)) h.fail("fault status has sources other than SYS_WERR");
                 if (!h.irq()) h.fail("o_irq low with SYS_WERR set");
               },
               !o.errors);
}

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
void test_reset_core(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = workload(o);
  std::vector<IrqPulse> irqs;
  Expected expected = reference_run(program, irqs, failures);
  Harness h(o, program, default_system(o), argc, argv);
  power_up(h);
  if (wait_running(h)) {
    h.run(2000 + o.seed * 731 % 3000);

    // Core domain alone, in mid-traffic
    h.set_core_reset(true);
    h.run(20);
    h.reset_system_space();
    h.set_core_reset(false);
    h.regs().reset();
    h.release().reset();
    h.clear_checkpoint();

    // First cycle after the reset: an APB access, checked against reset values
    h.apb_read(reg::EPOCH_TIMER);
    h.apb_read(reg::CTRL);
    if (read_reg(h, reg::EPOCH_COUNT) != 0) h.fail("EPOCH_COUNT not zero after the core-domain reset");
    configure_skew(h);
    if (wait_running(h)) h.finish(expected, true);
  }
  adopt(h, failures);
}

void test_reset_ref(const Options &o, int argc, char **argv, Failures &failures) {
  lockstep_run(o, argc, argv, failures, workload(o), default_system(o), {},
               [&](Harness &h) {
                 h.apb_write(reg::WDT_WINDOW_MAX, 0x123456);
                 h.run(3000);

                 // Reference domain alone, in mid-traffic
                 h.set_ref_reset(true);
                 h.regs().ref_in_reset = true;
                 h.run(600);
                 h.apb_read(reg::WDT_WINDOW_MAX);
                 h.apb_write(reg::WDT_CTRL, 1);
                 h.set_ref_reset(false);
                 h.run(200);
                 h.regs().ref_in_reset = false;

                 h.apb_read(reg::WDT_WINDOW_MAX);
                 uint64_t status = h.fault_status();
                 if (!(status >> SRC_REF_RST & 1)) h.fail("REF_RST not raised by a reference-domain reset");
                 if (status & ~(1ull << SRC_REF_RST)) h.fail("sources other than REF_RST raised");
                 if (!h.irq()) h.fail("o_irq low with REF_RST set");
                 h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_REF_RST);
                 h.run(20);
                 if (h.irq()) h.fail("o_irq still high after REF_RST was cleared");
               });
}

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
void test_regs(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.ops           = 3000;
  Harness h(o, p, default_system(o), argc, argv);
  power_up(h);
  wait_running(h);

  // Reset values of every predicted register
  static const uint32_t addrs[] = {reg::ID, reg::VERSION, reg::CTRL, reg::SKEW, reg::EPOCH_TIMER,
                                   reg::FAULT_POLICY, reg::CBUF_HW, reg::UNDO_HW, reg::SELFTEST_PERIOD,
                                   reg::LOCK, reg::REGION_EN, reg::FCU_INJECT_LO, reg::FCU_INJECT_HI,
                                   reg::WDT_CTRL, reg::WDT_WINDOW_MIN, reg::WDT_WINDOW_MAX, reg::CLKMON_CTRL,
                                   reg::CLKMON_WINDOW, reg::CLKMON_LOW, reg::CLKMON_HIGH};
  for (uint32_t a : addrs) h.apb_read(a);
  for (uint32_t n = 0; n < 8; ++n) {
    h.apb_read(reg::REGION_BASE + 4 * n);
    h.apb_read(reg::REGION_LIMIT + 4 * n);
    h.apb_read(reg::FCU_REACT + 4 * n);
  }

  // Read and write patterns, then the defaults again
  static const uint32_t patterns[] = {0xffffffff, 0x5a5a5a5a, 0xa5a5a5a5, 0};
  for (uint32_t pattern : patterns) {
    for (uint32_t n = 0; n < 8; ++n) {
      h.apb_write(reg::REGION_BASE + 4 * n, pattern ^ n);
      h.apb_write(reg::REGION_LIMIT + 4 * n, pattern ^ (n << 4));
      h.apb_read(reg::REGION_BASE + 4 * n);
      h.apb_read(reg::REGION_LIMIT + 4 * n);
    }
    h.apb_write(reg::WDT_WINDOW_MIN, pattern);
    h.apb_read(reg::WDT_WINDOW_MIN);
    h.apb_write(reg::CLKMON_WINDOW, pattern);
    h.apb_read(reg::CLKMON_WINDOW);
    h.apb_write(reg::FCU_REACT + 12, pattern & 0x11111111);
    h.apb_read(reg::FCU_REACT + 12);
  }
  h.apb_write(reg::FCU_REACT + 12, RegisterModel().value(reg::FCU_REACT + 12));
  h.apb_write(reg::CLKMON_WINDOW, 500);
  h.apb_write(reg::SELFTEST_PERIOD, 4096);
  h.apb_read(reg::SELFTEST_PERIOD);
  h.apb_write(reg::EPOCH_TIMER, 30000);
  h.apb_read(reg::EPOCH_TIMER);

  // W1S bits read as zero
  h.apb_write(reg::CTRL, reg::CTRL_SCRUB_EN | reg::CTRL_SELFTEST_REQ);
  h.apb_read(reg::CTRL);

  // PSLVERR: read-only, unmapped, partial strobes
  h.apb_write(reg::ID, 0);
  h.apb_write(reg::EPOCH_COUNT, 5);
  h.apb_write(reg::FCU_FIRST, 1);
  h.apb_write(0x0fc, 1);
  h.apb_write(0x2f0, 1);
  h.apb_read(0x2f0);
  h.apb_read(0x1bc);
  h.apb_write(reg::EPOCH_TIMER, 1234, 0x3);
  h.apb_read(reg::EPOCH_TIMER);

  // Configuration lock
  h.apb_write(reg::LOCK, 1);
  h.apb_write(reg::LOCK, 0);
  h.apb_read(reg::LOCK);
  h.apb_write(reg::EPOCH_TIMER, 25000);
  h.apb_write(reg::SKEW, 2);
  h.apb_write(reg::REGION_EN, 0xff);
  h.apb_write(reg::WDT_WINDOW_MAX, 7);
  h.apb_read(reg::EPOCH_TIMER);
  h.apb_read(reg::SKEW);
  h.apb_read(reg::REGION_EN);
  h.apb_write(reg::FCU_INJECT_LO, 0);
  h.apb_read(reg::FCU_INJECT_LO);

  // Fault-unit lock
  h.apb_write(reg::LOCK, 2);
  h.apb_read(reg::LOCK);
  h.apb_write(reg::FCU_REACT, 0);
  h.apb_write(reg::FCU_INJECT_HI, 1);
  h.apb_read(reg::FCU_REACT);
  h.apb_read(reg::FCU_INJECT_HI);

  h.run(200);
  if (h.failstop()) h.fail("fail-stop during register accesses");
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Fault campaign
// ----------------------------------------------------------------------------
// Flips one output bit at the next cycle outside a self-test window.
uint64_t flip_outside_window(Harness &h, int core, int bit) {
  h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window");
  uint64_t at = h.now() + 1;
  h.flip_output(core, bit, at);
  h.run(2);
  return at;
}

uint32_t recovery_count(Harness &h) { return read_reg(h, reg::RECOVERY_COUNT); }

// A transient must be recovered and leave the images of a fault-free run.
void transient_run(const Options &o, int argc, char **argv, Failures &failures, ProgramConfig program,
                   int flips, uint64_t spacing, const std::function<void(Harness &)> &configure = {},
                   const std::function<uint64_t(Harness &, int)> &inject = {},
                   const SubordinateConfig *system = nullptr, int recoveries_expected = -1) {
  if (recoveries_expected < 0) recoveries_expected = flips;
  std::vector<IrqPulse> irqs = default_irqs(program);
  Expected expected          = reference_run(program, irqs, failures);
  Harness h(o, program, system ? *system : default_system(o), argc, argv);
  for (const auto &p : irqs) h.add_irq({p.cycle + 400, p.line, p.length});
  power_up(h, [&] {
    if (configure) configure(h);
  });
  if (wait_running(h)) {
    Random random(o.seed * 31 + 7);
    for (int k = 0; k < flips; ++k) {
      h.run(spacing + random.below(uint32_t(spacing)));
      if (h.core(0).finished()) {
        h.fail("the program ended before transient " + std::to_string(k + 1) + ", lengthen it");
        break;
      }
      if (inject)
        inject(h, k);
      else
        flip_outside_window(h, int(random.below(2)), int(random.below(CORE_OUT_W)));
      h.run(3000);
      if (h.failstop()) {
        h.fail("fail-stop after transient " + std::to_string(k + 1) + ", recovery was expected");
        break;
      }
    }
    if (!h.failstop()) {
      uint32_t recoveries = recovery_count(h);
      if (recoveries != uint32_t(recoveries_expected))
        h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected " + std::to_string(recoveries_expected));
      if (recoveries_expected && h.restores_checked() == 0) h.fail("no checkpoint restore was seen");
      h.finish(expected, false);
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

void test_transient(const Options &o, int argc, char **argv, Failures &failures) {
  transient_run(o, argc, argv, failures, workload(o), std::max(1, o.injections), 4000);
}

// A false alarm on one comparator output for one cycle
void test_cmp_transient(const Options &o, int argc, char **argv, Failures &failures) {
  transient_run(o, argc, argv, failures, workload(o), 1, 3000, {}, [&](Harness &h, int) {
    h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window");
    int copy = int(o.seed % 2);
    h.force_alarm(copy, true, (o.seed / 2) % 2 ? 3 : 0);
    h.run(1);
    h.force_alarm(copy, false, 0);
    h.run(2);
    return h.now();
  });
}

// One state word of core 1 flipped: the save stream at the latest shows it.
// Registers and scratch words keep a flipped bit until the next save.
void test_state_flip(const Options &o, int argc, char **argv, Failures &failures) {
  transient_run(o, argc, argv, failures, workload(o), 1, 3000, {}, [&](Harness &h, int) {
    Random random(o.seed * 13);
    int word = random.chance(0.5) ? 1 + int(random.below(31)) : CoreModel::SCRATCH + int(random.below(100));
    h.flip_state(1, word, int(random.below(64)));
    h.run_until([&] { return read_reg(h, reg::RECOVERY_COUNT) != 0 || h.failstop(); }, 30000,
                "a recovery from the flipped state word");
    return h.now();
  });
}

void test_repeated(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  Harness h(o, p, default_system(o), argc, argv);
  power_up(h);
  if (wait_running(h)) {
    Random random(o.seed);
    for (int k = 0; k < 4; ++k) {
      h.run(1500 + random.below(1500));
      flip_outside_window(h, 1, int(random.below(CORE_OUT_W)));
      h.run(2500);
      if (k < 3 && h.failstop()) {
        h.fail("fail-stop after " + std::to_string(k + 1) + " transients, the fourth count gives it");
        break;
      }
    }
    if (!h.failstop()) h.fail("no fail-stop after four transients within the clear window");
    h.run(100);
    if (!h.nmi()) h.fail("o_nmi low after fail-stop");
    if (h.pins_toggling(8)) h.fail("fail-safe pins still toggle after fail-stop");
    if (h.core(0).in_reset() == false) h.fail("core 0 not held in reset after fail-stop");
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// A permanent fault must end in fail-stop with no corrupted write.
void expect_failstop(Harness &h, int source, uint64_t limit) {
  if (!h.run_until([&] { return h.failstop(); }, limit, "fail-stop")) return;
  h.run(50);
  uint64_t status = h.fault_status();
  if (source >= 0 && !(status >> source & 1))
    h.fail(std::string("fail-stop without source ") + source_name(source) + " in the status");
  if (!h.nmi()) h.fail("o_nmi low after fail-stop");
  if (h.pins_toggling(8)) h.fail("fail-safe pins still toggle after fail-stop");
  uint32_t st = read_reg(h, reg::STATUS);
  if (!(st & reg::STATUS_FAILSTOP)) h.fail("STATUS.FAILSTOP clear after fail-stop");
  h.check_no_corruption();
}

void test_rsq_stuck(const Options &o, int argc, char **argv, Failures &failures) {
  Harness h(o, workload(o), default_system(o), argc, argv);
  h.force_seq_reset(int(o.seed % 2), true, (o.seed / 2) % 2);
  power_up(h);
  expect_failstop(h, SRC_RSQ, 2000);
  if (h.core(0).pc() != 0 || h.core(1).pc() != 0) h.fail("a core ran with one sequencer copy stuck in reset");
  adopt(h, failures);
}

void test_fence_stuck_open(const Options &o, int argc, char **argv, Failures &failures) {
  Harness h(o, workload(o), default_system(o), argc, argv);
  power_up(h);
  if (wait_running(h)) {
    h.run(500);
    h.force_open(0, true, true);
    expect_failstop(h, SRC_SELFTEST, 4096 + 2000);
  }
  adopt(h, failures);
}

void test_cmp_stuck_equal(const Options &o, int argc, char **argv, Failures &failures) {
  Harness h(o, workload(o), default_system(o), argc, argv);
  power_up(h);
  if (wait_running(h)) {
    h.run(500);
    h.force_alarm(0, true, 2);
    expect_failstop(h, SRC_SELFTEST, 4096 + 2000);
  }
  adopt(h, failures);
}

void test_ext_alarm(const Options &o, int argc, char **argv, Failures &failures) {
  for (int level = 0; level < 2; ++level) {
    Harness h(o, workload(o), default_system(o), argc, argv);
    power_up(h);
    if (wait_running(h)) {
      int pair = int(o.seed % 32);
      h.run(300);
      h.ext_alarm(pair, level, level);
      h.run(50);
      uint64_t status = h.fault_status();
      if (!(status >> (SRC_EXT0 + pair) & 1))
        h.fail("external pair " + std::to_string(pair) + " stuck at " + std::to_string(level * 3) + " not in the status");
      if (!h.irq()) h.fail("o_irq low with an external alarm (reaction interrupt)");
      if (h.failstop()) h.fail("fail-stop for an external alarm with reaction interrupt");

      // Cleared while still stuck, the bit sets again
      h.apb_write(reg::FCU_STATUS_HI, 1u << pair);
      h.run(20);
      if (!(h.fault_status() >> (SRC_EXT0 + pair) & 1)) h.fail("stuck external alarm not raised again after clear");

      // Healthy again, then cleared for good
      h.ext_alarm(pair, 1, 0);
      h.run(20);
      h.apb_write(reg::FCU_STATUS_HI, 1u << pair);
      h.run(20);
      if (h.fault_status()) h.fail("status not clear after the alarm pair recovered");
      if (h.irq()) h.fail("o_irq still high after the status was cleared");
      if (!h.pins_toggling(16)) h.fail("fail-safe pins stopped for an external alarm");
    }
    h.check_no_corruption();
    adopt(h, failures);
  }
}

// Every source injected through FCU_INJECT, with its default reaction
void test_fcu_inject(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.ops           = 4000;
  Harness h(o, p, default_system(o), argc, argv);
  int first = o.source >= 0 ? o.source : 0, last = o.source >= 0 ? o.source : NUM_SRC - 1;
  // A source under log, interrupt or NMI is cleared by W1C and the next
  // one follows without a reset, which saves a TCM initialization.
  bool clean = false;
  for (int s = first; s <= last; ++s) {
    bool recover = RegisterModel().reaction(s) == REACT_RECOVER;
    if ((o.filter == "recover" && !recover) || (o.filter == "other" && recover)) continue;
    if (!clean) {
      power_up(h);
      if (!wait_running(h)) break;
    }
    clean = false;
    h.run(200);
    Reaction reaction = h.regs().reaction(s);
    h.apb_write(s < 32 ? reg::FCU_INJECT_LO : reg::FCU_INJECT_HI, 1u << (s % 32));
    h.run(40);
    if (reaction != REACT_FAILSTOP && reaction != REACT_RECOVER)
      h.apb_write(s < 32 ? reg::FCU_INJECT_LO : reg::FCU_INJECT_HI, 0);
    h.run(reaction == REACT_RECOVER ? 3000 : 40);
    uint64_t status = h.fault_status();
    std::string name = std::string(source_name(s)) + " (" + std::to_string(s) + ")";
    if (!(status >> s & 1)) h.fail("injected " + name + " not in FCU_STATUS");
    uint32_t first_fault = read_reg(h, reg::FCU_FIRST);
    if (!(first_fault >> 31) || (first_fault & 63) != uint32_t(s))
      h.fail("FCU_FIRST " + std::to_string(first_fault) + " after injecting " + name);
    bool fs = h.failstop();
    switch (reaction) {
      case REACT_LOG:
        if (h.irq() || h.nmi() || fs) h.fail(name + " with reaction log drove irq, nmi or fail-stop");
        break;
      case REACT_IRQ:
        if (!h.irq() || fs) h.fail(name + " with reaction interrupt: irq " + std::to_string(h.irq()));
        break;
      case REACT_NMI:
        if (!h.nmi() || fs) h.fail(name + " with reaction NMI: nmi " + std::to_string(h.nmi()));
        break;
      case REACT_RECOVER:
        if (fs) h.fail(name + " with reaction recover ended in fail-stop");
        else if (recovery_count(h) != 1) h.fail(name + " with reaction recover: RECOVERY_COUNT not 1");
        break;
      case REACT_FAILSTOP:
        if (!fs || !h.nmi() || h.pins_toggling(8)) h.fail(name + " with reaction fail-stop did not fail-stop");
        break;
    }

    // Clear before the next source
    if (reaction == REACT_LOG || reaction == REACT_IRQ || reaction == REACT_NMI) {
      status = h.fault_status();
      if (status & 0xffffffffull) h.apb_write(reg::FCU_STATUS_LO, uint32_t(status));
      if (status >> 32) h.apb_write(reg::FCU_STATUS_HI, uint32_t(status >> 32));
      h.run(4);
      if (h.fault_status() || h.irq() || h.nmi() || (read_reg(h, reg::FCU_FIRST) >> 31))
        h.fail(name + ": FCU_STATUS, FCU_FIRST.VALID, irq or nmi left after the W1C");
      clean = !h.failstop() && h.fence_open() && h.pins_toggling(4);
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Corner cases
// ----------------------------------------------------------------------------
void test_ckpt_mismatch(const Options &o, int argc, char **argv, Failures &failures) {
  transient_run(o, argc, argv, failures, workload(o), 1, 2000, {}, [](Harness &h, int) {
    h.run_until([&] { return h.core(1).out().save_valid; }, 30000, "a checkpoint capture");
    h.flip_output(1, output_bit("save.data[17]"), h.now());
    h.run(2);
    return h.now();
  });
}

void test_recovery_mismatch(const Options &o, int argc, char **argv, Failures &failures) {
  transient_run(o, argc, argv, failures, workload(o), 1, 3000, {}, [](Harness &h, int) {
    flip_outside_window(h, 1, output_bit("axi.ar[20]"));
    h.run_until([&] { return h.core(1).in_reset() || h.failstop(); }, 3000, "the reset of a recovery");
    h.run_until([&] { return (h.core(1).out().rest_ready && !h.core(1).in_reset()) || h.failstop(); }, 3000,
                "the restore of a recovery");
    h.flip_output(1, output_bit("rest_ready"), h.now() + 1);
    h.run(2);
    return h.now();
  }, nullptr, 2);
}

ProgramConfig overlap_program(const Options &o) {
  ProgramConfig p = workload(o);
  p.tcm_16ths     = 4;
  p.load_span     = 0x800;
  p.store_span    = 0x800;
  p.bstore_pm     = 30;
  p.bload_pm      = 20;
  return p;
}

void test_overlap(const Options &o, int argc, char **argv, Failures &failures) {
  lockstep_run(o, argc, argv, failures, overlap_program(o), default_system(o));
}

void set_ni_region(Harness &h, uint64_t base, uint64_t limit) {
  h.apb_write(reg::REGION_BASE, uint32_t(base >> 12));
  h.apb_write(reg::REGION_LIMIT, uint32_t(limit >> 12));
  h.apb_write(reg::REGION_EN, 1);
}

void test_ni_full(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.tcm_16ths     = 2;
  p.store_pm      = 400;
  p.load_pm       = 50;
  p.ni_pm         = 2;
  lockstep_run(o, argc, argv, failures, p, default_system(o), [](Harness &h) {
    set_ni_region(h, NIDEV_BASE, NIDEV_BASE + NIDEV_SIZE - 1);
    h.apb_write(reg::EPOCH_TIMER, 200000);
  }, [](Harness &h) {
    h.run(30000);
    if (read_reg(h, reg::CLOSE_COUNT + 4) == 0) h.fail("no non-idempotent close");
    if (read_reg(h, reg::CLOSE_COUNT + 4 * 1) == 0) h.fail("the commit buffer never reached high water");
  });
}

void test_ckpt_double(const Options &o, int argc, char **argv, Failures &failures) {
  Options one = o;
  one.source  = SRC_CKPT_UE;
  test_fcu_inject(one, argc, argv, failures);
}

// ----------------------------------------------------------------------------
// Design-review cases visible at the top
// ----------------------------------------------------------------------------
void test_dr01(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.hot_words     = 4;
  p.hot_16ths     = 16;
  p.tcm_16ths     = 16;
  p.bstore_pm     = 1;
  p.store_pm      = 300;
  lockstep_run(o, argc, argv, failures, p, default_system(o));
}

void test_dr02(const Options &o, int argc, char **argv, Failures &failures) {
  Options heavy      = o;
  heavy.backpressure = 0.8;
  ProgramConfig p    = workload(o);
  p.tcm_16ths        = 6;
  p.bload_pm         = 10;
  transient_run(heavy, argc, argv, failures, p, 1, 3000, {}, [](Harness &h, int) {
    h.run_until([&] { return h.system_write_stalled() && !h.in_selftest(); }, 40000, "a stalled system write");
    h.flip_output(1, output_bit("axi.w.data[63]"), h.now() + 1);
    h.run(2);
    return h.now();
  });
}

void test_dr03(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.single_id     = true;
  p.error_pm      = 10;
  p.ni_pm         = 5;
  p.tcm_16ths     = 8;
  lockstep_run(o, argc, argv, failures, p, default_system(o), [](Harness &h) {
    set_ni_region(h, ERR_BASE, ERR_BASE + ERR_SIZE - 1);
    h.apb_write(reg::REGION_BASE + 4, uint32_t(NIDEV_BASE >> 12));
    h.apb_write(reg::REGION_LIMIT + 4, uint32_t(NIDEV_BASE >> 12));
    h.apb_write(reg::REGION_EN, 3);
  }, {}, false);
}

void test_dr04(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = overlap_program(o);
  p.bload_pm      = 60;
  lockstep_run(o, argc, argv, failures, p, default_system(o));
}

// The same program with every access under one ID
void test_dr04_single_id(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = overlap_program(o);
  p.bload_pm      = 60;
  p.single_id     = true;
  lockstep_run(o, argc, argv, failures, p, default_system(o));
}

void test_dr05(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.hot_16ths     = 0;
  p.cold_words    = 4000;
  p.store_pm      = 350;
  SubordinateConfig slow = default_system(o);
  slow.memory_latency    = 200;
  transient_run(o, argc, argv, failures, p, 1, 2000, [](Harness &h) { h.apb_write(reg::UNDO_HW, 300); },
                [](Harness &h, int) {
                  h.run_until([&] { return h.core(1).out().save_valid; }, 40000, "a checkpoint capture");
                  h.flip_output(1, output_bit("save.data[40]"), h.now());
                  h.run(2);
                  return h.now();
                },
                &slow);
}

void test_dr07(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.ni_pm         = 5;
  transient_run(o, argc, argv, failures, p, 1, 2000,
                [](Harness &h) { set_ni_region(h, NIDEV_BASE, NIDEV_BASE + NIDEV_SIZE - 1); },
                [](Harness &h, int) {
                  h.run_until([&] {
                    const AxiAx *w = h.core(1).active_write();
                    return w && decode_target(w->addr) == Target::NI_DEVICE && h.core(1).out().w_valid;
                  }, 60000, "a non-idempotent write beat");
                  h.flip_output(1, output_bit("axi.w.data[5]"), h.now());
                  h.run(2);
                  return h.now();
                });
}

void test_dr08(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.hot_words     = 8;
  p.hot_16ths     = 16;
  transient_run(o, argc, argv, failures, p, 2, 1500);
}

// Lock to split and back, with a transient during the lock-entry restore
void test_dr09(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 30000;
  auto configure  = [](Harness &h) {
    // Core 1 reads its own TCM half in split mode, which was never written.
    RegisterModel defaults;
    h.apb_write(reg::FCU_REACT, defaults.value(reg::FCU_REACT) & ~(7u << (4 * (SRC_TCM_UE % 8))));
    h.apb_write(reg::FCU_REACT + 8, defaults.value(reg::FCU_REACT + 8) & ~(7u << (4 * (SRC_TCM_RD % 8))));
  };
  transient_run(o, argc, argv, failures, p, 1, 6000, configure, [](Harness &h, int) {
    uint32_t ctrl = h.regs().value(reg::CTRL);
    h.apb_write(reg::CTRL, ctrl | reg::CTRL_SPLIT_REQ);
    if (!h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) return h.now();
    h.set_split(true);
    h.run(5000);
    h.apb_write(reg::CTRL, ctrl & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC));
    if (!h.run_until([&] { return h.core(1).in_reset(); }, 20000, "the lock-entry reset")) return h.now();
    if (!h.run_until([&] { return h.core(1).out().rest_ready && !h.core(1).in_reset(); }, 2000,
                     "the lock-entry restore"))
      return h.now();
    h.flip_output(1, output_bit("rest_ready"), h.now() + 2);
    h.run_until([&] { return !(read_reg(h, reg::STATUS) & reg::STATUS_MODE); }, 20000, "lock mode");
    h.set_split(false);
    return h.now();
  });
}

void test_dr10(const Options &o, int argc, char **argv, Failures &failures) {
  lockstep_run(o, argc, argv, failures, workload(o), default_system(o), {}, [](Harness &h) {
    h.apb_write(reg::WDT_WINDOW_MAX, 400);
    h.apb_write(reg::WDT_CTRL, 1);
    // 400 reference cycles are about 3,400 core cycles.
    for (int k = 0; k < 8; ++k) {
      h.run(2000);
      h.apb_write(reg::WDT_KICK, 0xc0de);
    }
    h.set_ref_reset(true);
    h.regs().ref_in_reset = true;
    h.run(400);
    h.set_ref_reset(false);
    h.regs().ref_in_reset = false;
    h.run(100);
    h.apb_write(reg::WDT_KICK, 0xc0de);
    h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_REF_RST);
    if (h.fault_status() >> SRC_WDT & 1) h.fail("WDT raised while kicked inside the window");

    // No kick: the configured window of 400 reference cycles must run out.
    h.run(400 * 9 + 2000);
    uint64_t status = h.fault_status();
    if (!(status >> SRC_WDT & 1)) h.fail("watchdog window not enforced after a reference-domain reset");
    if (!h.nmi()) h.fail("o_nmi low with WDT set (reaction NMI)");
    h.apb_write(reg::WDT_CTRL, 0);
    h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_WDT);
  }, false);
}

void test_dr14(const Options &o, int argc, char **argv, Failures &failures) {
  lockstep_run(o, argc, argv, failures, workload(o), default_system(o), {}, [](Harness &h) {
    uint64_t selftests = read_reg(h, reg::SELFTEST_COUNT);
    for (int k = 0; k < 40; ++k) {
      h.run(500);
      if (!h.pins_toggling(500)) {
        h.fail("fail-safe pins stopped in a fault-free run");
        break;
      }
    }
    if (read_reg(h, reg::SELFTEST_COUNT) < selftests + 3) h.fail("fewer than 3 self-tests in 20,000 cycles");
  });
}

// A flip of core 0's RREADY inside a self-test window, with a read in flight
void test_dr18(const Options &o, int argc, char **argv, Failures &failures) {
  lockstep_run(o, argc, argv, failures, workload(o), default_system(o), {}, [](Harness &h) {
    int  bit       = output_bit("axi.r_ready");
    bool placed    = false;
    bool presented = false;
    // A beat presented on port 0 is preferred, a read still owed is taken
    // after 8 windows without one.
    for (int attempt = 0; attempt < 100 && !placed && !h.failed(); ++attempt) {
      if (!h.run_until([&] { return h.in_selftest(); }, 20000, "a self-test window")) return;
      // Only the first cycles of the window are masked through the compare
      // pipeline; later steps load live vectors again, so a flip there is
      // compared like any other.
      for (int step = 0; h.in_selftest() && !placed; ++step) {
        presented = h.system_r_waiting(0);
        if (step < 8 && (presented || (attempt >= 8 && h.probe().reads_outstanding > 0))) {
          h.flip_output(0, bit, h.now());
          placed = true;
        } else {
          h.cycle();
        }
      }
    }
    if (!placed) return h.fail("no self-test window with a system read in flight");
    h.run(200);
    const Injection &inj = h.fence().injections.back();
    std::printf("RREADY flip at cycle %llu, %s the window, R beat on port 0 %s\n", (unsigned long long)inj.cycle,
                inj.in_window ? "inside" : "outside", presented ? "presented" : "owed");
    if (!inj.in_window) h.fail("RREADY flip at cycle " + std::to_string(inj.cycle) + " missed the self-test window");
    if (h.failstop()) h.fail("fail-stop after an RREADY flip inside a self-test window");
    if (recovery_count(h) != 0) h.fail("recovery after an RREADY flip inside a self-test window");
  });
}

// ----------------------------------------------------------------------------
// Split mode
// ----------------------------------------------------------------------------
// System memory only, so that neither core reads a TCM half it never wrote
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

bool enter_lock(Harness &h, bool from_core1) {
  uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
  h.set_capture_core(from_core1 ? 1 : 0);
  h.apb_write(reg::CTRL, ctrl | (from_core1 ? reg::CTRL_LOCK_SRC : 0));
  if (!h.run_until([&] { return h.core(1).in_reset(); }, 20000, "the lock-entry reset")) return false;
  h.set_split(false);
  bool locked = h.run_until([&] {
    return !h.core(0).in_reset() && !h.core(0).halted() && h.fence_open() &&
           !(read_reg(h, reg::STATUS) & reg::STATUS_MODE);
  }, 20000, "lock mode with the fence open");
  h.set_capture_core(0);
  return locked;
}

size_t wrong_loads(const CoreModel &core, const Expected &expected) {
  size_t wrong = 0;
  for (const auto &l : core.loads()) {
    auto it = expected.loads.find(l.pc);
    if (it == expected.loads.end() || it->second != l.value) wrong++;
  }
  return wrong + (core.loads().size() < expected.loads.size() ? 1 : 0);
}

void compare_memory(Harness &h, const char *port, const MemoryImage &got, const MemoryImage &expected) {
  auto differences = got.differences(expected);
  if (differences.empty()) return;
  char text[160];
  std::snprintf(text, sizeof text, "%s memory differs at 0x%llx: 0x%016llx, expected 0x%016llx (%zu words)", port,
                (unsigned long long)differences[0], (unsigned long long)got.read(differences[0]),
                (unsigned long long)expected.read(differences[0]), differences.size());
  h.fail(text);
}

// Both cores run the program to its end in split mode under backpressure.
void test_split_backpressure(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = split_program(o);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 14000;
  p.bload_pm      = 15;
  p.bstore_pm     = 15;
  Expected expected = reference_run(p, {}, failures);
  Harness h(o, p, default_system(o), argc, argv);
  power_up(h);
  if (wait_running(h)) {
    h.run(1500);
    if (enter_split(h)) {
      std::array<uint64_t, 2> start{h.system_beats(0), h.system_beats(1)};
      uint64_t limit = 40 * expected.cycles + 200000;
      h.run_until([&] { return (h.core(0).finished() && h.core(1).finished()) || h.failstop(); }, limit,
                  "the end of the program on both cores");
      h.run(500);
      uint64_t beats0 = h.system_beats(0) - start[0], beats1 = h.system_beats(1) - start[1];
      std::printf("split mode: %llu beats on port 0, %llu on port 1\n", (unsigned long long)beats0,
                  (unsigned long long)beats1);
      if (beats0 < 3000 || beats1 < 3000) h.fail("fewer than 3000 beats on a system port in split mode");
      for (int c = 0; c < 2; ++c)
        if (size_t wrong = wrong_loads(h.core(c), expected))
          h.fail("core " + std::to_string(c) + ": " + std::to_string(wrong) + " loads differ from the reference");
      compare_memory(h, "port 0", h.space().memory, expected.memory);
      compare_memory(h, "port 1", h.split_space().memory, expected.memory);
      if (h.failstop()) h.fail("fail-stop in split mode");
      if (uint64_t status = h.fault_status())
        h.fail("fault status 0x" + std::to_string(status) + " after the split-mode run");
      if (enter_lock(h, false)) h.finish(expected, true);
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// A recover reaction in split mode must end in fail-stop.
void test_dr19(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = split_program(o);
  p.ops           = 8000;
  Harness h(o, p, default_system(o), argc, argv);
  int source = SRC_TCM_UE;
  power_up(h, [&] {
    uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
    uint32_t shift = 4 * uint32_t(source % 8);
    h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | uint32_t(REACT_RECOVER) << shift);
  });
  if (wait_running(h)) {
    h.run(1000);
    if (enter_split(h)) {
      h.run(1500);
      uint32_t before = recovery_count(h);
      h.apb_write(reg::FCU_INJECT_LO, 1u << source);
      h.run(3000);
      uint64_t status = h.fault_status();
      std::printf("split mode, %s injected: fail-stop %d, nmi %d, RECOVERY_COUNT %u\n", source_name(source),
                  h.failstop(), h.nmi(), recovery_count(h));
      if (!(status >> source & 1)) h.fail(std::string(source_name(source)) + " not in FCU_STATUS");
      if (!h.failstop() || !h.nmi() || h.pins_toggling(8))
        h.fail("recover reaction in split mode did not fail-stop");
      if (recovery_count(h) != before) h.fail("recover reaction in split mode ran a recovery");
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// Lock entry from core 1 must map core 1's TCM half to the low addresses.
// Shadows of both halves are built from the TCM writes seen at the cores,
// and every later TCM read of a fully known word is checked against them.
void test_dr21(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.ops           = 12000;
  Harness h(o, p, default_system(o), argc, argv);
  auto configure = [&] {
    // Core 1 reads words of its own half that it never wrote.
    RegisterModel defaults;
    h.apb_write(reg::FCU_REACT, defaults.value(reg::FCU_REACT) & ~(7u << (4 * (SRC_TCM_UE % 8))));
    h.apb_write(reg::FCU_REACT + 8, defaults.value(reg::FCU_REACT + 8) & ~(7u << (4 * (SRC_TCM_RD % 8))));
  };

  struct Word {
    uint64_t data  = 0;
    uint8_t  known = 0;
  };
  using Shadow = std::map<uint16_t, Word>;
  std::array<Shadow, 2> half;
  Shadow lock;
  std::map<uint16_t, bool> rewritten;
  enum class Phase { BEFORE, LEAVING, AFTER } phase = Phase::BEFORE;
  std::array<int, 2> pending{-1, -1};
  uint64_t checked = 0, telling = 0, wrong = 0;

  auto write = [](Shadow &shadow, uint16_t addr, uint64_t data, uint8_t strb) {
    Word &w = shadow[addr];
    for (int b = 0; b < 8; ++b)
      if (strb >> b & 1) w.data = (w.data & ~(0xffull << (8 * b))) | (data & 0xffull << (8 * b));
    w.known |= strb;
  };
  auto check = [&](const Shadow &shadow, int core, uint16_t addr, uint64_t data) {
    auto it = shadow.find(addr);
    if (it == shadow.end() || it->second.known != 0xff) return;
    checked++;
    if (it->second.data != data && wrong++ < 4) {
      char text[160];
      std::snprintf(text, sizeof text, "cycle %llu: core %d read TCM word 0x%x as 0x%016llx, expected 0x%016llx",
                    (unsigned long long)h.now(), core, addr, (unsigned long long)data,
                    (unsigned long long)it->second.data);
      h.fail(text);
    }
    if (&shadow != &lock || rewritten.count(addr)) return;
    auto other = half[0].find(addr);
    if (other != half[0].end() && other->second.known == 0xff && other->second.data != it->second.data) telling++;
  };

  h.set_observer([&] {
    const RecoveryProbe &probe = h.probe();
    if (phase == Phase::LEAVING && h.core(0).in_reset()) {
      lock  = half[1];
      phase = Phase::AFTER;
    }
    for (int c = 0; c < 2; ++c) {
      const CoreOut &out = probe.core_out[c];
      const CoreIn  &in  = probe.core_in[c];
      bool own = c == 0 || (h.split() && phase != Phase::AFTER);
      if (pending[c] >= 0 && own) {
        if (phase == Phase::AFTER && c == 0) check(lock, 0, uint16_t(pending[c]), in.tcm_rdata);
        else if (phase != Phase::AFTER && h.split()) check(half[c], c, uint16_t(pending[c]), in.tcm_rdata);
      }
      pending[c] = -1;
      if (!out.tcm_req || !in.tcm_ready || !own) continue;
      if (!out.tcm_we) {
        pending[c] = out.tcm_addr;
      } else if (phase == Phase::AFTER) {
        if (c == 0) {
          write(lock, out.tcm_addr, out.tcm_wdata, out.tcm_wstrb);
          rewritten[out.tcm_addr] = true;
        }
      } else {
        write(half[c], out.tcm_addr, out.tcm_wdata, out.tcm_wstrb);
      }
    }
  });

  power_up(h, configure);
  if (wait_running(h)) {
    uint32_t init = h.core(0).readback_words();
    h.run_until([&] { return h.core(0).pc() > init + 500; }, 200000, "the end of the TCM initialization");
    if (enter_split(h)) {
      // Own interrupt of each core, so the handler words of the halves differ
      h.run(500);
      uint64_t count0 = h.core(0).state(CoreModel::IRQ_COUNT), count1 = h.core(1).state(CoreModel::IRQ_COUNT);
      h.set_core_irq(0, 1ull << 5);
      h.set_core_irq(1, 1ull << 9);
      h.run_until([&] {
        return h.core(0).state(CoreModel::IRQ_COUNT) > count0 && h.core(1).state(CoreModel::IRQ_COUNT) > count1;
      }, 20000, "the interrupt of each core");
      h.set_core_irq(0, 0);
      h.set_core_irq(1, 0);
      h.run(3000);
      uint64_t irqs1 = h.core(1).state(CoreModel::IRQ_COUNT);
      phase          = Phase::LEAVING;
      if (enter_lock(h, true)) {
        if (h.core(0).state(CoreModel::IRQ_COUNT) != irqs1)
          h.fail("core 0 did not take core 1's state at lock entry from core 1");
        h.run_until([&] { return h.core(0).finished() || h.failstop(); }, 40 * 20000 + 400000,
                    "the end of the program");
        h.run(200);
      }
    }
  }
  h.set_observer({});
  std::printf("lock entry from core 1: %llu TCM reads checked, %llu of them tell the halves apart\n",
              (unsigned long long)checked, (unsigned long long)telling);
  if (phase != Phase::AFTER) h.fail("lock entry from core 1 not seen");
  if (h.failstop()) h.fail("fail-stop around lock entry from core 1");
  if (telling == 0) h.fail("no TCM read after lock entry told the halves apart");
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Epoch close triggers
// ----------------------------------------------------------------------------
void close_trigger(const Options &o, int argc, char **argv, Failures &failures, int cause, ProgramConfig p,
                   const std::function<void(Harness &)> &configure,
                   const std::function<void(Harness &)> &during = {}) {
  lockstep_run(o, argc, argv, failures, p, default_system(o), configure, [&](Harness &h) {
    if (during) during(h);
    h.run(20000);
    if (h.core(0).finished()) h.fail("the program ended inside the 20,000 cycles of the close count, lengthen it");
    uint32_t closes = read_reg(h, reg::CLOSE_COUNT + 4 * uint32_t(cause));
    std::printf("closes of cause %d: %u\n", cause, closes);
    if (closes == 0) h.fail("no epoch close of cause " + std::to_string(cause));
    print_closes(h);
  });
}

void test_epoch_timer(const Options &o, int argc, char **argv, Failures &failures) {
  close_trigger(o, argc, argv, failures, 0, workload(o), [](Harness &h) { h.apb_write(reg::EPOCH_TIMER, 3000); });
}

void test_epoch_cbuf(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.tcm_16ths     = 2;
  close_trigger(o, argc, argv, failures, 1, p, [](Harness &h) { h.apb_write(reg::CBUF_HW, (64u << 16) | 6); });
}

void test_epoch_undo(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.hot_16ths     = 4;
  close_trigger(o, argc, argv, failures, 2, p, [](Harness &h) { h.apb_write(reg::UNDO_HW, 24); });
}

void test_epoch_sw(const Options &o, int argc, char **argv, Failures &failures) {
  lockstep_run(o, argc, argv, failures, workload(o), default_system(o), {}, [](Harness &h) {
    uint64_t before = h.commits();
    for (int k = 0; k < 5; ++k) {
      h.run(1500);
      h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    }
    h.run(1500);
    uint32_t closes = read_reg(h, reg::CLOSE_COUNT + 12);
    if (closes != 5) h.fail("CLOSE_COUNT software " + std::to_string(closes) + " after 5 requests");
    if (h.commits() < before + 5) h.fail("fewer commits than software close requests");
  });
}

void test_epoch_ni(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.ni_pm         = 2;
  std::vector<IrqPulse> irqs = default_irqs(p);
  Failures scratch;
  Expected expected = reference_run(p, irqs, scratch);
  lockstep_run(o, argc, argv, failures, p, default_system(o),
               [](Harness &h) { set_ni_region(h, NIDEV_BASE, NIDEV_BASE + NIDEV_SIZE - 1); },
               [&](Harness &h) {
                 h.run_until([&] { return h.core(0).finished(); }, 400000, "the end of the program");
                 uint32_t closes = read_reg(h, reg::CLOSE_COUNT + 16);
                 if (closes != expected.ni_accesses)
                   h.fail("CLOSE_COUNT non-idempotent " + std::to_string(closes) + ", " +
                          std::to_string(expected.ni_accesses) + " accesses were made");
               });
}

// ----------------------------------------------------------------------------
// Targets
// ----------------------------------------------------------------------------
void test_stall(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 60000;
  p.cold_words    = LARGE_FOOTPRINT;
  p.readback      = false;
  // The TCM reads as zero after reset, and the workload has no set-up phase.
  p.init_tcm      = false;
  lockstep_run(o, argc, argv, failures, p, default_system(o), {}, [&](Harness &h) {
    uint64_t start  = h.now();
    uint64_t stall0 = read_reg(h, reg::STALL_CYCLES);
    uint64_t seen0  = h.observed_stall();
    uint64_t epochs = h.commits();
    h.run_until([&] { return h.core(0).finished(); }, 40ull * p.ops, "the end of the workload");
    uint64_t cycles = h.now() - start;
    uint64_t stall  = read_reg(h, reg::STALL_CYCLES) - stall0;
    uint64_t seen   = h.observed_stall() - seen0;
    uint64_t closes = h.commits() - epochs;
    double   pct    = 100.0 * double(stall) / double(cycles);
    double   seen_pct = 100.0 * double(seen) / double(cycles);
    double   per_close = closes ? double(seen) / double(closes) : 0.0;
    std::printf("stall workload: %llu cycles, %llu closes\n", (unsigned long long)cycles, (unsigned long long)closes);
    std::printf("  STALL_CYCLES          %llu (%.2f%%)\n", (unsigned long long)stall, pct);
    std::printf("  stall seen at core 0  %llu (%.2f%%), target 3%%\n", (unsigned long long)seen, seen_pct);
    std::printf("  self-test busy        %llu cycles\n", (unsigned long long)h.test_windows());
    std::printf("  non-idempotent access costs one close, about %.0f cycles\n", per_close);
    print_closes(h);
    if (seen_pct > 3.0 || pct > 3.0) h.fail("stall above 3% of cycles");
    if (closes == 0) h.fail("no epoch closed during the stall measurement");
  });
}

void test_fence(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o);
  p.cold_words    = LARGE_FOOTPRINT;
  Harness h(o, p, default_system(o), argc, argv);
  Random random(o.seed * 977);
  int count = o.injections ? o.injections : 12;
  std::vector<bool> reacted;
  for (int k = 0; k < count; ++k) {
    power_up(h);
    if (!wait_running(h)) break;
    h.run(300 + random.below(3000));
    int core = int(random.below(2)), bit = int(random.below(CORE_OUT_W));
    // Every fourth injection is placed inside a self-test window.
    if (k % 4 == 3) {
      h.run_until([&] { return h.in_selftest(); }, 6000, "a self-test window");
      h.flip_output(core, bit, h.now());
    } else {
      flip_outside_window(h, core, bit);
    }
    h.run(200);
    reacted.push_back(h.failstop() || read_reg(h, reg::RECOVERY_COUNT) != 0);
  }

  int limit = o.skew + 3;
  int outside = 0, inside = 0, inside_detected = 0, worst_admit = -1, worst_open = -1, worst_pins = -1;
  const auto &injections = h.fence().injections;
  for (size_t k = 0; k < injections.size(); ++k) {
    const Injection &inj = injections[k];
    if (inj.in_window) {
      inside++;
      if (k < reacted.size() && reacted[k]) inside_detected++;
      continue;
    }
    outside++;
    worst_admit = std::max(worst_admit, int(inj.admit_latency));
    worst_open  = std::max(worst_open, int(inj.open_latency));
    worst_pins  = std::max(worst_pins, int(inj.pins_latency));
    if (inj.admit_latency < 0 || inj.admit_latency > limit)
      h.fail("flip of core " + std::to_string(inj.core) + " " + inj.field + " at cycle " + std::to_string(inj.cycle) +
             " fenced after " + std::to_string(inj.admit_latency) + " cycles, target " + std::to_string(limit));
  }
  std::printf("fence latency, skew %d (target %d cycles)\n", o.skew, limit);
  std::printf("  %-4s %-20s %8s %6s %6s %6s %s\n", "core", "output", "cycle", "admit", "open", "pins", "window");
  for (const auto &inj : injections)
    std::printf("  %-4d %-20s %8llu %6lld %6lld %6lld %s\n", inj.core, inj.field.c_str(),
                (unsigned long long)inj.cycle, (long long)inj.admit_latency, (long long)inj.open_latency,
                (long long)inj.pins_latency, inj.in_window ? "inside" : "outside");
  std::printf("  %-22s %6s %8s %8s %8s\n", "injections", "count", "admit", "open", "pins");
  std::printf("  %-22s %6d %8d %8d %8d\n", "outside self-test", outside, worst_admit, worst_open, worst_pins);
  std::printf("  %-22s %6d %8s %8s %8s  (%d with a reaction)\n", "inside self-test", inside, "-", "-", "-",
              inside_detected);
  if (inside_detected) h.fail("an output flip inside a self-test window had an effect");
  h.check_no_corruption();
  adopt(h, failures);
}

// Recovery from a full undo log and a full checkpoint. The footprint
// writes at the start of the program are distinct TCM words, so one epoch of
// them fills the log.
void test_recovery_time(const Options &o, int argc, char **argv, Failures &failures) {
  constexpr uint32_t budget        = 1500;
  constexpr uint32_t undo_mark_max = 0x3ff;

  ProgramConfig p = workload(o);
  p.cold_words    = LARGE_FOOTPRINT;
  transient_run(o, argc, argv, failures, p, 1, 1, {}, [&](Harness &h, int) {
    // First epoch closes at the default mark and leaves a full checkpoint
    if (!h.run_until([&] { return h.commits() > 0; }, 20000, "the first commit")) return h.now();

    // The log never counts past 512 and holds further writes instead, so a
    // mark above 512 keeps the epoch open with the log full.
    h.apb_write(reg::UNDO_HW, undo_mark_max);
    uint32_t ckpt_words = (read_reg(h, reg::STATUS) >> 16) & 0x1ff;

    // Full log, or a count that stopped rising with the write held
    uint32_t last = 0, unchanged = 0;
    h.run_until([&] {
      uint32_t count = h.probe().undo_count;
      unchanged      = count == last ? unchanged + 1 : 0;
      last           = count;
      return count >= uint32_t(UNDO_ENTRIES) || (count > 0 && unchanged >= 200);
    }, 20000, "a full undo log");
    uint32_t entries = h.probe().undo_count;
    if (!h.core(0).out().tcm_req || !h.core(0).out().tcm_we)
      h.fail("core 0 is not held at a TCM write with the undo log full");

    // Flip and trace
    uint64_t at = flip_outside_window(h, 1, output_bit("tcm.wdata[0]"));
    uint64_t discard = 0, replay = 0, drain_end = 0, drain = 0, drain_level = 0;
    uint64_t restore_first = 0, restore_last = 0, seen = 0;
    uint32_t restored = 0, undo_at_resume = 0;
    std::array<uint64_t, 2> released{0, 0}, resumed{0, 0};
    std::array<bool, 2> in_reset{false, false};
    h.run_until([&] {
      const RecoveryProbe &s = h.probe();
      if (s.cycle == seen || s.cycle < at) return false;
      seen = s.cycle;
      if (s.discard && !discard) discard = s.cycle;
      if (!discard) return false;
      if (s.replay && !replay) replay = s.cycle;
      if (s.drain) drain_level++;
      else if (!drain_end) drain_end = s.cycle;
      if (s.reads_outstanding > 0 && !resumed[1]) drain++;
      for (int c = 0; c < 2; ++c) {
        if (!s.core_in[c].rst_n) in_reset[c] = true;
        else if (in_reset[c] && !released[c]) released[c] = s.cycle;
        if (released[c] && s.core_in[c].resume && !resumed[c]) {
          resumed[c] = s.cycle;
          if (c == 0) undo_at_resume = s.undo_count;
        }
      }
      if (s.core_in[0].rest_valid && s.core_out[0].rest_ready) {
        if (!restored) restore_first = s.cycle;
        restored++;
        restore_last = s.cycle;
      }
      return resumed[0] && resumed[1];
    }, 20000, "the resume of both cores after the recovery");

    // Normal epochs again for the rest of the program
    h.apb_write(reg::UNDO_HW, RegisterModel().value(reg::UNDO_HW));
    if (!resumed[0] || !resumed[1]) return h.now();

    uint64_t total = std::max(resumed[0], resumed[1]) - at;
    auto rel       = [&](uint64_t c) { return c ? (long long)(c - at) : -1ll; };
    std::printf("recovery: total %llu cycles, drain %llu cycles, undo entries %u, checkpoint words %u, "
                "target %u + drain\n",
                (unsigned long long)total, (unsigned long long)drain, entries, restored, budget);
    std::printf("  %-28s %6s\n", "event", "cycle");
    std::printf("  %-28s %6d\n", "flip of core 1 tcm.wdata[0]", 0);
    std::printf("  %-28s %6lld\n", "discard pulse", rel(discard));
    std::printf("  %-28s %6lld\n", "replay pulse", rel(replay));
    std::printf("  %-28s %6lld\n", "sequencer drain ended", rel(drain_end));
    std::printf("  %-28s %6lld %6lld\n", "core reset released (0, 1)", rel(released[0]), rel(released[1]));
    std::printf("  %-28s %6lld %6lld\n", "restore first and last word", rel(restore_first), rel(restore_last));
    std::printf("  %-28s %6lld %6lld\n", "resume (core 0, core 1)", rel(resumed[0]), rel(resumed[1]));
    std::printf("  sequencer drain level %llu cycles, STATUS.CKPT_WORDS %u before the flip\n",
                (unsigned long long)drain_level, ckpt_words);

    if (entries != uint32_t(UNDO_ENTRIES))
      h.fail("undo log held " + std::to_string(entries) + " entries at the flip, it holds " +
             std::to_string(UNDO_ENTRIES));
    if (restored != uint32_t(STATE_WORDS) || ckpt_words != uint32_t(STATE_WORDS))
      h.fail("checkpoint of " + std::to_string(restored) + " restored words (CKPT_WORDS " + std::to_string(ckpt_words) +
             "), " + std::to_string(STATE_WORDS) + " expected");
    if (undo_at_resume != 0) h.fail("undo log holds " + std::to_string(undo_at_resume) + " entries at the resume");
    if (total - drain > budget)
      h.fail("recovery took " + std::to_string(total - drain) + " cycles without the drain, target " +
             std::to_string(budget));
    return h.now();
  });
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct Registrar {
  Registrar() {
    auto &r                  = test_registry();
    r["model_selftest"]      = test_model_selftest;
    r["smoke"]               = test_smoke;
    r["random"]              = test_random;
    r["reset_core"]          = test_reset_core;
    r["reset_ref"]           = test_reset_ref;
    r["regs"]                = test_regs;
    r["transient"]           = test_transient;
    r["repeated"]            = test_repeated;
    r["cmp_transient"]       = test_cmp_transient;
    r["state_flip"]          = test_state_flip;
    r["rsq_stuck"]           = test_rsq_stuck;
    r["fence_stuck_open"]    = test_fence_stuck_open;
    r["cmp_stuck_equal"]     = test_cmp_stuck_equal;
    r["ext_alarm"]           = test_ext_alarm;
    r["fcu_inject"]          = test_fcu_inject;
    r["ckpt_mismatch"]       = test_ckpt_mismatch;
    r["recovery_mismatch"]   = test_recovery_mismatch;
    r["overlap"]             = test_overlap;
    r["ni_full"]             = test_ni_full;
    r["ckpt_double"]         = test_ckpt_double;
    r["dr01"]                = test_dr01;
    r["dr02"]                = test_dr02;
    r["dr03"]                = test_dr03;
    r["dr04"]                = test_dr04;
    r["dr04_single_id"]      = test_dr04_single_id;
    r["dr05"]                = test_dr05;
    r["dr07"]                = test_dr07;
    r["dr08"]                = test_dr08;
    r["dr09"]                = test_dr09;
    r["dr10"]                = test_dr10;
    r["dr14"]                = test_dr14;
    r["dr18"]                = test_dr18;
    r["dr19"]                = test_dr19;
    r["dr21"]                = test_dr21;
    r["split_backpressure"]  = test_split_backpressure;
    r["epoch_timer"]         = test_epoch_timer;
    r["epoch_cbuf"]          = test_epoch_cbuf;
    r["epoch_undo"]          = test_epoch_undo;
    r["epoch_sw"]            = test_epoch_sw;
    r["epoch_ni"]            = test_epoch_ni;
    r["stall"]               = test_stall;
    r["fence"]               = test_fence;
    r["recovery_time"]       = test_recovery_time;
  }
} registrar;

}  // namespace

// ----------------------------------------------------------------------------
// Entry point
// ----------------------------------------------------------------------------
int main(int argc, char **argv) {
  Options o;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    auto value    = [&]() -> std::string { return i + 1 < argc ? argv[++i] : ""; };
    if (a == "--test") o.test = value();
    else if (a == "--seed") o.seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (a == "--skew") o.skew = std::atoi(value().c_str());
    else if (a == "--cycles") o.cycles = std::strtoull(value().c_str(), nullptr, 0);
    else if (a == "--footprint") default_footprint = uint32_t(std::strtoul(value().c_str(), nullptr, 0));
    else if (a == "--backpressure") o.backpressure = std::atof(value().c_str());
    else if (a == "--core-backpressure") o.core_backpressure = std::atof(value().c_str());
    else if (a == "--errors") o.errors = true;
    else if (a == "--injections") o.injections = std::atoi(value().c_str());
    else if (a == "--source") o.source = std::atoi(value().c_str());
    else if (a == "--filter") o.filter = value();
    else if (a == "--tcm-only") o.tcm_only = true;
    else if (a == "--watchdog") o.watchdog = std::strtoull(value().c_str(), nullptr, 0);
    else if (a == "--verbose") o.verbose = true;
    else if (a == "--ref-period") o.ref_period = std::strtoull(value().c_str(), nullptr, 0);
    else if (a.rfind("+", 0) == 0) continue;
    else {
      std::printf("FAIL unknown option %s\n", a.c_str());
      return 2;
    }
  }

  auto &registry = test_registry();
  auto it        = registry.find(o.test);
  if (it == registry.end()) {
    std::printf("tests:");
    for (const auto &kv : registry) std::printf(" %s", kv.first.c_str());
    std::printf("\nFAIL unknown test '%s'\n", o.test.c_str());
    return 2;
  }
  if (o.ref_period < 2) {
    std::printf("FAIL reference period %llu ps too short\n", (unsigned long long)o.ref_period);
    return 2;
  }
  if (default_footprint < 2 || default_footprint > IRQ_TCM_BASE) {
    std::printf("FAIL footprint %u outside 2..%u words\n", default_footprint, IRQ_TCM_BASE);
    return 2;
  }
  if (o.skew < 0 || o.skew > 3) {
    std::printf("FAIL skew %d outside 0..3\n", o.skew);
    return 2;
  }

  std::printf("test %s seed %llu skew %d\n", o.test.c_str(), (unsigned long long)o.seed, o.skew);
  Failures failures;
  it->second(o, argc, argv, failures);
  if (!failures.empty()) {
    size_t shown = o.verbose ? failures.size() : 12;
    for (size_t k = 1; k < failures.size() && k < shown; ++k) std::printf("error: %s\n", failures[k].c_str());
    std::printf("FAIL %s\n", failures.front().c_str());
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
