// ============================================================================
// tests_ports_chan.cpp  Request lines, voted handshakes and alarm pairs
// ============================================================================

#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint64_t HELD          = ~0ull >> 2;
constexpr int      REARM_LINE    = 11;
constexpr uint32_t QUIET_TIMER   = 200000;
constexpr uint32_t FAIL_COUNT_2  = 100u << 8 | 2u;
constexpr uint64_t STUCK_AR_BIT  = 1ull << 36;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
// Few stores and no TCM fill, so that no high-water close falls between
// the test's own closes and a request can be taken at once.
ProgramConfig quiet_program(const Options &o) {
  ProgramConfig p;
  p.seed          = o.seed;
  p.init_tcm      = false;
  p.ops           = o.cycles ? uint32_t(o.cycles) : 3000;
  p.load_pm       = 250;
  p.store_pm      = 40;
  p.device_pm     = 20;
  p.tcm_16ths     = 8;
  p.debug_words   = true;
  p.ready_drop_pm = uint32_t(o.core_backpressure * 1000 + 0.5);
  return p;
}

DirectRig ideal_rig(const ProgramConfig &program, const std::vector<IrqPulse> &irqs,
                    const std::vector<IrqPulse> &debug) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  r.irqs                  = irqs;
  r.debug                 = debug;
  return DirectRig(r);
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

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

bool running(Harness &h) {
  for (int c = 0; c < h.core_count(); ++c)
    if (h.core(c).pc() == 0) return false;
  return h.fence_open();
}

bool start(Harness &h, int cores) {
  if (h.core_count() != cores) {
    h.fail("the harness was built with " + std::to_string(h.core_count()) + " cores, the test needs " +
           std::to_string(cores));
    return false;
  }
  power_up(h);
  return h.run_until([&] { return running(h); }, 4000, "start-up with the fence open");
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// ----------------------------------------------------------------------------
// Request raised again after the checkpoint
// ----------------------------------------------------------------------------
// Core 0's line (--filter irq or debug) is served and a close commits its
// taken flag. The line then falls until both cores have cleared the flag and
// rises again, and once core 0 has taken it a flipped core 1 output rolls
// back to that checkpoint. The second request must still be served, once, so
// the counts and the images equal those of the fault-free run.
void test_ports_rearm(const Options &o, int argc, char **argv, Failures &failures) {
  bool debug      = o.filter == "debug";
  ProgramConfig p = quiet_program(o);

  std::vector<IrqPulse> first  = {{800, REARM_LINE, 400}, {1600, REARM_LINE, HELD}};
  DirectRig ideal              = debug ? ideal_rig(p, {}, first) : ideal_rig(p, first, {});
  std::string error            = ideal.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  uint64_t want = debug ? ideal.core().debug_count() : ideal.core().state(CoreModel::IRQ_COUNT);
  if (want != 2) failures.push_back("reference run served the request " + std::to_string(want) + " times, not 2");
  Expected expected = ideal.expected();

  Harness h(o, p, default_system(o), argc, argv);
  h.check_lines(true);
  auto drive = [&](bool level) {
    if (debug)
      h.set_core_debug(0, level);
    else
      h.set_core_irq(0, level ? 1ull << REARM_LINE : 0);
  };
  auto flag = [&](int c) {
    return debug ? bool(h.core(c).state(CoreModel::DEBUG) & 1)
                 : bool(h.core(c).state(CoreModel::IRQ_PREV) >> REARM_LINE & 1);
  };
  auto count = [&](int c) {
    return debug ? h.core(c).debug_count() : h.core(c).state(CoreModel::IRQ_COUNT);
  };
  auto in_handler = [&](int c) {
    uint64_t active = h.core(c).state(CoreModel::IRQ_ACTIVE);
    return debug ? active == CoreModel::DEBUG_ACTIVE : active == uint64_t(REARM_LINE) + 1;
  };

  bool ok = start(h, 2);
  if (ok) {
    h.apb_write(reg::EPOCH_TIMER, QUIET_TIMER);
    h.run(300 + o.seed % 200);

    // First request, served and committed
    drive(true);
    ok = h.run_until([&] { return count(0) == 1 && count(1) == 1 && !in_handler(0) && !in_handler(1); }, 20000,
                     "the first request served by both cores");
  }
  uint64_t commits = 0, committed = 0;
  if (ok) {
    uint64_t before = h.commits();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    ok = h.run_until([&] { return h.commits() > before || h.failstop(); }, 20000, "the close after the first request");
    ok = ok && !h.failstop();
    commits   = h.commits();
    committed = h.now();
    if (ok && !flag(0)) h.fail("taken flag clear at the commit after the first request");
  }

  // Drop and raise again
  uint64_t dropped = 0, raised = 0, discards = 0;
  if (ok) {
    drive(false);
    dropped = h.now();
    ok      = h.run_until([&] { return !flag(0) && !flag(1); }, 20000, "both taken flags cleared by the low line");
    h.run(2 + uint64_t(o.skew));
  }
  if (ok) {
    drive(true);
    raised = h.now();
    ok     = h.run_until([&] { return in_handler(0) || flag(0); }, 20000, "core 0 taking the second request");
  }
  if (ok) {
    h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window");
    discards = h.discards();
    h.flip_output(1, output_bit("axi.ar[20]"), h.now() + 1);
    h.run(2);
    std::printf("%s line: committed at %llu flagged, dropped at %llu, raised at %llu, core 1 flipped at %llu\n",
                debug ? "debug" : "interrupt", (unsigned long long)committed, (unsigned long long)dropped,
                (unsigned long long)raised, (unsigned long long)h.now() - 1);
    if (h.commits() != commits) h.fail("a commit fell between the drop and the flip, the case was not set up");
    ok = h.run_until([&] { return h.discards() > discards || h.failstop(); }, 3000, "the discard of the recovery") &&
         !h.failstop();
  }
  // Line shown low to each core out of reset under the hold
  std::array<uint64_t, 2> shown_low{0, 0};
  if (ok) {
    h.set_observer([&] {
      for (int c = 0; c < 2; ++c) {
        const CoreIn &in = h.core_in(c);
        bool line        = debug ? in.dbg_req : bool(in.irq >> REARM_LINE & 1);
        if (in.rst_n && in.irq_hold && !line) shown_low[size_t(c)]++;
      }
    });
    ok = h.run_until([&] { return h.core(0).in_reset() || h.failstop(); }, 100, "the reset of the recovery");
    ok = ok && h.run_until([&] { return (!h.core(0).in_reset() && !h.core(0).halted()) || h.failstop(); }, 4000,
                           "core 0 resumed after the recovery");
    ok = ok && !h.failstop();
  }
  if (ok) {
    uint64_t resumed = h.now();
    bool served      = h.run_until([&] { return count(0) >= 2 || h.failstop(); }, 6000,
                                   "the second request served after the recovery");
    if (served) std::printf("second request served %llu cycles after the resume\n",
                            (unsigned long long)(h.now() - resumed));
    else std::printf("after the recovery: core 0 count %llu, flag %d, line high\n",
                     (unsigned long long)count(0), int(flag(0)));
    h.set_observer({});
    std::printf("line shown low under the hold for %llu cycles to core 0, %llu to core 1\n",
                (unsigned long long)shown_low[0], (unsigned long long)shown_low[1]);
    for (int c = 0; c < 2; ++c)
      if (!shown_low[size_t(c)])
        h.fail("core " + std::to_string(c) + " never saw the line low out of reset under the hold");
    h.finish(expected, false);
    uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
    if (recoveries != 1) h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected 1");
    for (int c = 0; c < 2; ++c)
      if (count(c) != want)
        h.fail("core " + std::to_string(c) + " served the " + (debug ? "debug request " : "interrupt ") +
               std::to_string(count(c)) + " times, expected " + std::to_string(want));
  }
  if (h.failstop()) h.fail("fail-stop in a run with one transient");
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// One differing handshake in three cores
// ----------------------------------------------------------------------------
// Core --source drives one handshake (--filter rready, bready, arvalid or
// awvalid) differently from the other two for one cycle: a ready high on a
// beat that the others leave waiting (the last R beat for rready), or a
// valid low in a cycle in which the block gives the ready. The block must
// mask that core, bring it back by a forward recovery without a rollback,
// and the run must end with the reference images.
struct FlipWatch {
  bool     armed    = false;
  uint64_t flipped  = 0;
  uint64_t masked   = 0;
  uint8_t  mask     = 0;
  uint64_t unmasked = 0;
  uint64_t discarded = 0;
  bool     ready_lost = false;
};

bool handshake_flip(const std::string &kind, int core, const Harness &h, CoreOut &out, const CoreIn &now) {
  bool others_low = true;
  for (int c = 0; c < 3; ++c) {
    if (c == core) continue;
    const CoreOut &o = h.core_driven(c);
    if (kind == "rready" && o.r_ready) others_low = false;
    if (kind == "bready" && o.b_ready) others_low = false;
  }
  if (!now.rst_n || now.halt_req) return false;
  if (kind == "rready" && now.r_valid && now.r_last && !out.r_ready && others_low) {
    out.r_ready = true;
    return true;
  }
  if (kind == "bready" && now.b_valid && !out.b_ready && others_low) {
    out.b_ready = true;
    return true;
  }
  if (kind == "arvalid" && out.ar_valid && now.ar_ready) {
    out.ar_valid = false;
    return true;
  }
  if (kind == "awvalid" && out.aw_valid && now.aw_ready) {
    out.aw_valid = false;
    return true;
  }
  return false;
}

void test_ports_handshake3(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = quiet_program(o);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 2000;
  p.store_pm      = 120;
  p.bload_pm      = 40;
  p.bstore_pm     = 20;
  p.tcm_16ths     = 6;
  p.debug_words   = false;
  int core        = o.source < 0 ? 0 : o.source % 3;
  const std::string kind = o.filter.empty() ? "rready" : o.filter;
  if (kind != "rready" && kind != "bready" && kind != "arvalid" && kind != "awvalid") {
    failures.push_back("unknown handshake " + kind);
    return;
  }
  DirectRig ideal   = ideal_rig(p, {}, {});
  std::string error = ideal.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  Expected expected = ideal.expected();

  Harness h(o, p, default_system(o), argc, argv);
  FlipWatch w;
  h.set_late_hook([&](int c, CoreOut &out, const CoreIn &now) {
    if (!w.armed || w.flipped || c != core || h.in_selftest()) return false;
    if (!handshake_flip(kind, core, h, out, now)) return false;
    w.flipped = h.now();
    h.measure_flip(core, h.now(), "axi." + kind);
    return true;
  });
  h.set_observer([&] {
    if (w.flipped && w.flipped + 1 == h.now()) {
      const CoreIn &in = h.core_in(core);
      if ((kind == "arvalid" && !in.ar_ready) || (kind == "awvalid" && !in.aw_ready)) w.ready_lost = true;
    }
    if (!w.flipped) return;
    if (h.probe().discard && !w.discarded) w.discarded = h.now();
    uint8_t mask = h.core_mask();
    if (mask && !w.masked) {
      w.masked = h.now();
      w.mask   = mask;
    }
    if (w.masked && !mask && !w.unmasked) w.unmasked = h.now();
  });

  if (start(h, 3)) {
    h.run(1200 + o.seed * 37 % 400);
    w.armed = true;
    if (h.run_until([&] { return w.flipped != 0; }, 8000, "a cycle for the " + kind + " flip on core " +
                                                           std::to_string(core))) {
      std::printf("core %d %s flipped at cycle %llu\n", core, kind.c_str(), (unsigned long long)w.flipped);
      if (w.ready_lost) h.fail("the block withdrew the ready when core " + std::to_string(core) + " alone dropped its valid");
      h.finish(expected, false);
      h.run_until([&] { return !w.masked || w.unmasked; }, 3000, "the end of the forward recovery");
      std::printf("mask %u set at %llu, cleared at %llu, first rollback at %llu\n", w.mask,
                  (unsigned long long)w.masked, (unsigned long long)w.unmasked, (unsigned long long)w.discarded);
      if (!w.masked) h.fail("no core masked after the flip");
      else if (w.mask != 1u << core) h.fail("mask " + std::to_string(w.mask) + ", expected core " + std::to_string(core));
      if (w.masked && !w.unmasked) h.fail("mask not cleared, no forward recovery completed");
      if (w.discarded)
        h.fail("rollback at cycle " + std::to_string(w.discarded) + " after a one-core handshake difference");
      if (h.failstop()) h.fail("fail-stop after a one-core handshake difference");
      uint64_t faults = h.fault_status();
      if (!(faults >> (SRC_MINOR0 + core) & 1)) h.fail("MINOR" + std::to_string(core) + " not set, status " + hex(faults));
      if (faults & (1ull << SRC_CMP0 | 1ull << SRC_CMP1)) h.fail("CMP0 or CMP1 raised, status " + hex(faults));
      uint32_t resyncs = read_reg(h, reg::RESYNC_COUNT);
      if (resyncs != 1) h.fail("RESYNC_COUNT " + std::to_string(resyncs) + ", expected 1");
      if (read_reg(h, reg::RECOVERY_COUNT) != 0) h.fail("RECOVERY_COUNT not 0 after a forward recovery");
    }
  }
  h.set_late_hook({});
  h.set_observer({});
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Lock exit and entry after a retirement
// ----------------------------------------------------------------------------
// Core 1's AR address has a bit stuck at 1 and FAULT_POLICY.FAIL_COUNT is 2,
// so one forward recovery is followed by its retirement. A lock exit must
// leave core 1 in reset, and a lock entry with LOCK_SRC naming core 1 must
// take core 0 as its source, restore cores 0 and 2 and resume them. Core 0
// carries the program throughout, so the images equal the reference.
void test_ports_retired_modes(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = quiet_program(o);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 2000;
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.readback      = false;
  p.debug_words   = false;
  DirectRig ideal   = ideal_rig(p, {}, {});
  std::string error = ideal.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  Expected expected = ideal.expected();

  Harness h(o, p, default_system(o), argc, argv);
  constexpr int RETIRED = 1;
  bool ok            = start(h, 3);
  uint64_t discards  = h.discards();
  if (ok) {
    h.apb_write(reg::FAULT_POLICY, FAIL_COUNT_2);
    h.run(400 + o.seed % 200);
    h.set_output_hook([](int core, CoreOut &out) {
      if (core == RETIRED) out.ar.addr |= STUCK_AR_BIT;
    });
    h.release().mismatch(h.now());
    ok = h.run_until(
        [&] { return h.now() % 64 == 0 && (read_reg(h, reg::CORE_STATUS) >> reg::CORE_STATUS_RETIRED_SHIFT & 7); },
        20000, "the retirement of core 1");
  }
  if (ok) {
    uint32_t status = read_reg(h, reg::CORE_STATUS);
    std::printf("retired at cycle %llu: CORE_STATUS %s, RESYNC_COUNT %u\n", (unsigned long long)h.now(),
                hex(status).c_str(), read_reg(h, reg::RESYNC_COUNT));
    if ((status >> reg::CORE_STATUS_RETIRED_SHIFT & 7) != 1u << RETIRED) h.fail("CORE_STATUS " + hex(status) +
                                                                               ", expected core 1 retired");
    if (read_reg(h, reg::RESYNC_COUNT) != 1) h.fail("RESYNC_COUNT not 1 before the retirement");
    h.run(300);
  }

  // Lock exit with core 1 retired
  uint64_t released = 0;
  if (ok) {
    h.set_observer([&] {
      if (h.core_in(RETIRED).rst_n) released++;
    });
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    ok = h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 10000, "split mode");
  }
  if (ok) {
    h.set_split(true);
    ok = h.run_until([&] { return !h.core(0).halted() && !h.core(0).in_reset(); }, 4000, "core 0 running in split mode");
    std::printf("split mode from cycle %llu\n", (unsigned long long)h.now());
    h.run(1000);
    if (h.system_beats(1)) h.fail("system port 1 carried traffic with core 1 retired");
  }

  // Lock entry that names the retired core
  if (ok) {
    uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
    h.set_capture_core(0);
    h.apb_write(reg::CTRL, ctrl | reg::CTRL_LOCK_SRC);
    ok = h.run_until([&] { return h.core(0).in_reset(); }, 10000, "the lock-entry reset of core 0");
  }
  if (ok) {
    h.set_split(false);
    ok = h.run_until([&] {
      return h.fence_open() && !h.core(0).in_reset() && !h.core(0).halted() && !h.core(2).in_reset() &&
             !h.core(2).halted();
    }, 10000, "cores 0 and 2 running in lock mode");
  }
  if (ok) {
    std::printf("lock mode from cycle %llu\n", (unsigned long long)h.now());
    if (read_reg(h, reg::STATUS) & reg::STATUS_MODE) h.fail("STATUS.MODE still split after the lock entry");
    h.finish(expected, false);
    if (h.failstop()) h.fail("fail-stop around the mode changes");
    if (h.discards() != discards)
      h.fail(std::to_string(h.discards() - discards) + " rollbacks in a run with one faulty core");
    uint32_t status = read_reg(h, reg::CORE_STATUS);
    if ((status >> reg::CORE_STATUS_RETIRED_SHIFT & 7) != 1u << RETIRED)
      h.fail("CORE_STATUS " + hex(status) + " at the end, expected core 1 still retired");
  }
  if (released) h.fail("retired core 1 out of reset in " + std::to_string(released) + " cycles");
  h.set_observer({});
  h.set_output_hook({});
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// External alarm pairs
// ----------------------------------------------------------------------------
// Three pairs chosen by the seed, both equal codes. One cycle of equal rails
// must give no status bit and no reaction, nor must a switch between the two
// code words. Two and three cycles are an alarm. The last pair has the
// fail-stop reaction, so its one-cycle glitch must not stop the block.
void drive_pair(Harness &h, int pair, int t, int f, uint64_t cycles, int healthy) {
  h.ext_alarm(pair, t, f);
  h.run(cycles);
  h.ext_alarm(pair, healthy, 1 - healthy);
}

void set_reaction(Harness &h, int source, uint32_t reaction) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | reaction << shift);
}

void test_ports_alarm_glitch(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = quiet_program(o);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 4000;
  Harness h(o, p, default_system(o), argc, argv);
  int pairs[3] = {int(o.seed % 32), int((o.seed * 7 + 11) % 32), int((o.seed * 13 + 5) % 32)};
  if (pairs[1] == pairs[0]) pairs[1] = (pairs[1] + 1) % 32;
  while (pairs[2] == pairs[0] || pairs[2] == pairs[1]) pairs[2] = (pairs[2] + 1) % 32;

  if (start(h, 2)) {
    set_reaction(h, SRC_EXT0 + pairs[2], REACT_FAILSTOP);
    h.run(200);
    for (int k = 0; k < 3 && !h.failstop(); ++k) {
      int pair     = pairs[k];
      bool stop    = k == 2;
      std::string name = "pair " + std::to_string(pair);

      // Code word 01, then back to 10, each switch on both rails at once
      h.ext_alarm(pair, 0, 1);
      h.run(3);
      h.ext_alarm(pair, 1, 0);
      h.run(3);
      h.ext_alarm(pair, 0, 1);
      h.run(1);
      h.ext_alarm(pair, 1, 0);
      h.run(20);
      if (h.fault_status() >> (SRC_EXT0 + pair) & 1) h.fail(name + " raised by a switch of code word");

      for (int level = 0; level < 2 && !h.failstop(); ++level) {
        std::string code = level ? "11" : "00";
        int healthy      = (level + k) % 2 ? 1 : 0;
        h.ext_alarm(pair, healthy, 1 - healthy);
        h.run(4);

        // One cycle
        drive_pair(h, pair, level, level, 1, healthy);
        h.run(20);
        uint64_t status = h.fault_status();
        if (status >> (SRC_EXT0 + pair) & 1) h.fail(name + " at " + code + " for one cycle set its status bit");
        if (h.irq()) h.fail(name + " at " + code + " for one cycle raised o_irq");
        if (h.failstop()) h.fail(name + " at " + code + " for one cycle gave fail-stop");
        if (!h.pins_toggling(8) && !h.failstop()) h.fail(name + " at " + code + " for one cycle stopped the pins");
        if (status >> (SRC_EXT0 + pair) & 1) h.apb_write(reg::FCU_STATUS_HI, 1u << pair);
        h.run(10);
        if (h.failstop() || (stop && level == 0)) continue;

        // Two and three cycles
        for (uint64_t cycles = 2; cycles <= 3; ++cycles) {
          drive_pair(h, pair, level, level, cycles, healthy);
          h.run(20);
          status = h.fault_status();
          std::string span = name + " at " + code + " for " + std::to_string(cycles) + " cycles";
          if (!(status >> (SRC_EXT0 + pair) & 1)) h.fail(span + " left its status bit clear");
          if (stop) {
            if (!h.failstop()) h.fail(span + " with the fail-stop reaction did not stop the block");
            break;
          }
          if (!h.irq()) h.fail(span + " left o_irq low (reaction interrupt)");
          h.apb_write(reg::FCU_STATUS_HI, 1u << pair);
          h.run(10);
          if (h.irq()) h.fail("o_irq still high after the status of " + name + " was cleared");
        }
      }
      h.ext_alarm(pair, 1, 0);
    }
    std::printf("pairs %d, %d and %d tried, the last with fail-stop, at cycle %llu\n", pairs[0], pairs[1], pairs[2],
                (unsigned long long)h.now());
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
    r["ports_rearm"]          = test_ports_rearm;
    r["ports_handshake3"]     = test_ports_handshake3;
    r["ports_retired_modes"]  = test_ports_retired_modes;
    r["ports_alarm_glitch"]   = test_ports_alarm_glitch;
  }
} registrar;

}  // namespace
