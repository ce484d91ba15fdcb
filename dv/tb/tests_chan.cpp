// ============================================================================
// tests_chan.cpp  Core 0 address readies and the hold after recovery
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint64_t HELD     = ~0ull >> 2;
constexpr int      IRQ_LINE = 5;

// Latency bounds after a recovery, before the drain is added
constexpr uint64_t BOUND_PLAIN  = 1500;
constexpr uint64_t BOUND_REPEAT = 2100;
// Cycles from the handshake of a repeated access to the fall of the hold
constexpr uint64_t REPEAT_FALL = 16;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
SubordinateConfig system_config(const Options &o) {
  SubordinateConfig s;
  s.seed           = o.seed;
  s.ready_chance   = 1.0 - o.backpressure;
  s.valid_chance   = 1.0 - o.backpressure / 2;
  s.latency_jitter = 30;
  s.interleave     = true;
  return s;
}

// Few stores, so that no high-water close falls soon after a recovery. The
// program masks interrupts while it fills the TCM, so it starts without that
// fill to let a rollback land where a request can be taken at once.
ProgramConfig quiet_program(const Options &o, uint32_t ni_pm) {
  ProgramConfig p;
  p.seed      = o.seed;
  p.init_tcm  = false;
  p.ops       = o.cycles ? uint32_t(o.cycles) : 6000;
  p.load_pm   = 250;
  p.store_pm  = 40;
  p.device_pm = 20;
  p.ni_pm     = ni_pm;
  p.tcm_16ths = 8;
  return p;
}

Expected ideal_run(const ProgramConfig &program, const std::vector<IrqPulse> &irqs, Failures &failures,
                   uint64_t *irq_count = nullptr) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  r.irqs                  = irqs;
  DirectRig rig(r);
  std::string error = rig.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  if (irq_count) *irq_count = rig.core().state(CoreModel::IRQ_COUNT);
  return rig.expected();
}

void set_region(Harness &h, int region, uint64_t base, uint64_t limit) {
  h.apb_write(reg::REGION_BASE + 4 * uint32_t(region), uint32_t(base >> 12));
  h.apb_write(reg::REGION_LIMIT + 4 * uint32_t(region), uint32_t(limit >> 12));
  h.apb_write(reg::REGION_EN, h.regs().value(reg::REGION_EN) | 1u << region);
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

void flip_outside_window(Harness &h) {
  h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window");
  h.flip_output(1, output_bit("axi.ar[20]"), h.now() + 1);
  h.run(2);
}

// ----------------------------------------------------------------------------
// Address readies of core 0
// ----------------------------------------------------------------------------
// With a region enabled, every AW and AR handshake at core 0 must belong to a
// request that was already presented in the previous cycle, whatever its
// address, and no address is taken while the halt is requested. The program
// mixes device accesses in and outside the region with memory traffic.
struct ReadyWatch {
  bool     aw_waiting = false;
  bool     ar_waiting = false;
  uint64_t aw_taken   = 0;
  uint64_t ar_taken   = 0;
  uint64_t ni_taken   = 0;
  uint64_t first_cycle = 0;
  uint64_t in_halt    = 0;
};

void test_chan_ready(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = quiet_program(o, 6);
  p.store_pm      = 150;
  p.bstore_pm     = 30;
  p.bload_pm      = 30;
  Expected expected = ideal_run(p, {}, failures);

  Harness h(o, p, system_config(o), argc, argv);
  power_up(h, [&] { set_region(h, 0, NIDEV_BASE, NIDEV_BASE + NIDEV_SIZE - 1); });
  ReadyWatch w;
  h.set_observer([&] {
    const RecoveryProbe &probe = h.probe();
    const CoreIn  &in          = probe.core_in[0];
    const CoreOut &out         = probe.core_out[0];
    bool aw                    = in.rst_n && out.aw_valid && in.aw_ready;
    bool ar                    = in.rst_n && out.ar_valid && in.ar_ready;
    bool regions               = h.regs().value(reg::REGION_EN) != 0;
    if (regions && ((aw && !w.aw_waiting) || (ar && !w.ar_waiting))) {
      if (w.first_cycle++ == 0)
        h.fail("cycle " + std::to_string(probe.cycle) + ": " + (aw && !w.aw_waiting ? "AW" : "AR") +
               " taken in the first cycle of its valid with a region enabled");
    }
    if ((aw || ar) && in.halt_req) {
      if (w.in_halt++ == 0) h.fail("cycle " + std::to_string(probe.cycle) + ": address taken with halt requested");
    }
    if (aw) w.aw_taken++;
    if (ar) w.ar_taken++;
    if ((aw && h.regs().in_ni_region(out.aw.addr)) || (ar && h.regs().in_ni_region(out.ar.addr))) w.ni_taken++;
    w.aw_waiting = in.rst_n && out.aw_valid && !in.aw_ready;
    w.ar_waiting = in.rst_n && out.ar_valid && !in.ar_ready;
  });
  if (wait_running(h)) h.finish(expected, true);
  h.set_observer({});
  std::printf("AW taken %llu, AR taken %llu, in a region %llu, taken in the first cycle %llu, with halt %llu\n",
              (unsigned long long)w.aw_taken, (unsigned long long)w.ar_taken, (unsigned long long)w.ni_taken,
              (unsigned long long)w.first_cycle, (unsigned long long)w.in_halt);
  if (w.aw_taken == 0 || w.ar_taken == 0 || w.ni_taken == 0) h.fail("too few address handshakes to judge");
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Request latency after a recovery
// ----------------------------------------------------------------------------
// Core 0's own line rises in the discard cycle of a recovery and stays high.
// The latency runs from that cycle to the first cycle with core 0's hold
// low, and the drain counts the cycles up to the resume in which a system
// read was still owed a beat.
struct HoldWatch {
  bool     armed     = false;
  bool     resumed   = false;
  uint64_t discard   = 0;
  uint64_t fall      = 0;
  uint64_t repeat    = 0;
  uint64_t drain     = 0;
  uint64_t ni_taken  = 0;
  uint64_t last_ni   = 0;
  uint64_t discards  = 0;
};

void watch_hold(Harness &h, HoldWatch &w) {
  h.set_observer([&h, &w] {
    const RecoveryProbe &probe = h.probe();
    const CoreIn  &in          = probe.core_in[0];
    const CoreOut &out         = probe.core_out[0];
    bool ni = in.rst_n && ((out.aw_valid && in.aw_ready && h.regs().in_ni_region(out.aw.addr)) ||
                           (out.ar_valid && in.ar_ready && h.regs().in_ni_region(out.ar.addr)));
    if (ni) {
      w.ni_taken++;
      w.last_ni = probe.cycle;
      if (w.armed && !w.repeat) w.repeat = probe.cycle;
    }
    if (probe.discard) w.discards++;
    if (probe.discard && !w.armed) {
      w.armed   = true;
      w.discard = probe.cycle;
      h.set_core_irq(0, 1ull << IRQ_LINE);
    }
    if (w.armed && !w.fall) {
      if (!w.resumed && probe.reads_outstanding > 0) w.drain++;
      if (probe.resume) w.resumed = true;
      if (!in.irq_hold) w.fall = probe.cycle;
    }
  });
}

void irq_recovery_run(const Options &o, int argc, char **argv, Failures &failures, bool repeat) {
  ProgramConfig p     = quiet_program(o, repeat ? 4 : 0);
  uint64_t want_irqs  = 0;
  Expected expected   = ideal_run(p, {{3000, IRQ_LINE, HELD}}, failures, &want_irqs);
  uint64_t bound_base = repeat ? BOUND_REPEAT : BOUND_PLAIN;

  Harness h(o, p, system_config(o), argc, argv);
  power_up(h, [&] {
    if (repeat) set_region(h, 0, NIDEV_BASE, NIDEV_BASE + NIDEV_SIZE - 1);
  });
  HoldWatch w;
  watch_hold(h, w);
  bool ok = wait_running(h);
  if (ok) {
    h.run(2000 + o.seed % 500);
    if (repeat) {
      // A flip 40 to 140 cycles after an access in the region, with no commit
      // between, leaves that access in the replay slot to be repeated.
      bool placed = false;
      for (int attempt = 0; attempt < 20 && !placed; ++attempt) {
        uint64_t seen = w.ni_taken;
        if (!h.run_until([&] { return w.ni_taken > seen; }, 100000, "an access in the region")) break;
        uint64_t commits = h.commits();
        h.run(40 + (o.seed + uint64_t(attempt)) % 100);
        placed = h.commits() == commits && !h.in_selftest();
      }
      ok = placed;
      if (!placed) h.fail("no access in the region was followed by a recovery in its own epoch");
    }
  }
  if (ok) {
    std::printf("core 1 output flipped at cycle %llu\n", (unsigned long long)h.now());
    flip_outside_window(h);
    ok = h.run_until([&] { return w.armed || h.failstop(); }, 3000, "the discard of the recovery") && !h.failstop();
  }
  if (ok) ok = h.run_until([&] { return w.fall != 0 || h.failstop(); }, 60000, "the fall of the hold");
  if (ok && !h.failstop()) {
    uint64_t latency = w.fall - w.discard;
    uint64_t bound   = bound_base + w.drain;
    std::printf("irq latency after recovery: %llu cycles (bound %llu)\n", (unsigned long long)latency,
                (unsigned long long)bound);
    std::printf("discard at cycle %llu, drain %llu cycles, hold low at cycle %llu", (unsigned long long)w.discard,
                (unsigned long long)w.drain, (unsigned long long)w.fall);
    if (repeat) std::printf(", repeat taken at cycle %llu", (unsigned long long)w.repeat);
    std::printf("\n");
    if (latency > bound) h.fail("hold low " + std::to_string(latency) + " cycles after the discard, bound " +
                                std::to_string(bound));
    if (repeat) {
      if (!w.repeat || w.repeat >= w.fall)
        h.fail("hold low before the repeated access was taken");
      else if (w.fall - w.repeat > REPEAT_FALL)
        h.fail("hold low " + std::to_string(w.fall - w.repeat) + " cycles after the repeated access, bound " +
               std::to_string(REPEAT_FALL));
    }
    uint64_t commits = h.commits();
    auto served      = [&] {
      const CoreModel &core = h.core(0);
      return (core.state(CoreModel::IRQ_PREV) >> IRQ_LINE & 1) && core.state(CoreModel::IRQ_ACTIVE) == 0;
    };
    if (h.run_until(served, 30000, "the handler of the request raised in the recovery") && !repeat &&
        h.commits() != commits)
      h.fail("request raised in the recovery taken only after the next commit");
  }
  h.set_observer({});
  if (ok && !h.failstop()) {
    h.finish(expected, false);
    uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
    if (recoveries != 1) h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected 1");
    for (int c = 0; c < 2; ++c) {
      uint64_t seen = h.core(c).state(CoreModel::IRQ_COUNT);
      if (seen != want_irqs)
        h.fail("core " + std::to_string(c) + " ran " + std::to_string(seen) + " interrupt handlers, expected " +
               std::to_string(want_irqs));
    }
  }
  if (h.failstop()) h.fail("fail-stop in a run with one transient");
  h.check_no_corruption();
  adopt(h, failures);
}

void test_chan_irq_recovery(const Options &o, int argc, char **argv, Failures &failures) {
  irq_recovery_run(o, argc, argv, failures, false);
}

void test_chan_irq_repeat(const Options &o, int argc, char **argv, Failures &failures) {
  irq_recovery_run(o, argc, argv, failures, true);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct Registrar {
  Registrar() {
    auto &r               = test_registry();
    r["chan_ready"]        = test_chan_ready;
    r["chan_irq_recovery"] = test_chan_irq_recovery;
    r["chan_irq_repeat"]   = test_chan_irq_repeat;
  }
} registrar;

}  // namespace
