// ============================================================================
// tests_vmd.cpp  Register, reaction, recovery and mode tests
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint64_t CORE_PERIOD_PS = 2353;
constexpr uint64_t NOMINAL_REF_PS = 20000;
constexpr uint32_t WDT_KEY        = 0xc0de;

constexpr uint32_t STATUS_ACTIVE_CKPT = 1u << 3;
constexpr uint32_t STATUS_FAULT_SHIFT = 8;
constexpr uint32_t STATUS_FAULT_MASK  = 7;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig workload(const Options &o, uint32_t ops) {
  ProgramConfig p;
  p.seed          = o.seed;
  p.ops           = o.cycles ? uint32_t(o.cycles) : ops;
  p.ready_drop_pm = uint32_t(o.core_backpressure * 1000 + 0.5);
  return p;
}

// System memory only, so that split mode reads no TCM half it never wrote
ProgramConfig split_program(const Options &o, uint32_t ops) {
  ProgramConfig p = workload(o, ops);
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  return p;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

uint32_t fault_count(Harness &h) { return read_reg(h, reg::STATUS) >> STATUS_FAULT_SHIFT & STATUS_FAULT_MASK; }

uint32_t recovery_count(Harness &h) { return read_reg(h, reg::RECOVERY_COUNT); }

uint64_t core_cycles(uint64_t ref_cycles) { return ref_cycles * NOMINAL_REF_PS / CORE_PERIOD_PS; }

bool wait_running(Harness &h, uint64_t limit = 4000) {
  bool ok = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, limit,
                        "start-up with the fence open");
  if (ok) {
    uint64_t status = h.fault_status();
    if (status) {
      h.fail("fault status " + hex(status) + " after start-up");
      h.apb_write(reg::FCU_STATUS_LO, uint32_t(status));
      h.apb_write(reg::FCU_STATUS_HI, uint32_t(status >> 32));
    }
  }
  return ok;
}

// Both cores out of reset and running with the fence open
bool running(Harness &h) {
  return h.fence_open() && !h.core(0).in_reset() && !h.core(0).halted() && !h.core(1).in_reset();
}

void set_reaction(Harness &h, int source, uint32_t code) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | code << shift);
}

void set_inject(Harness &h, int source, bool on) {
  uint32_t addr = source < 32 ? reg::FCU_INJECT_LO : reg::FCU_INJECT_HI;
  uint32_t bit  = 1u << (source % 32);
  uint32_t now  = h.regs().value(addr);
  h.apb_write(addr, on ? now | bit : now & ~bit);
}

// Injection held for a few cycles, long enough for the fault unit to see it
void pulse_inject(Harness &h, int source) {
  set_inject(h, source, true);
  h.run(6);
  set_inject(h, source, false);
}

void clear_status(Harness &h) {
  uint64_t status = h.fault_status();
  if (status & 0xffffffffull) h.apb_write(reg::FCU_STATUS_LO, uint32_t(status));
  if (status >> 32) h.apb_write(reg::FCU_STATUS_HI, uint32_t(status >> 32));
}

bool wait_recovered(Harness &h, uint64_t limit = 6000) {
  h.run(4);
  return h.run_until([&] { return running(h) || h.failstop(); }, limit, "the end of the recovery");
}

// Fail-stop with its visible effects
void check_failstop(Harness &h, const std::string &what) {
  if (!h.failstop()) return h.fail(what + ": no fail-stop");
  h.run(20);
  if (!h.nmi()) h.fail(what + ": o_nmi low after fail-stop");
  if (h.pins_toggling(8)) h.fail(what + ": fail-safe pins still toggle after fail-stop");
  if (!h.core(0).in_reset() || !h.core(1).in_reset()) h.fail(what + ": cores not held in reset after fail-stop");
  if (!(read_reg(h, reg::STATUS) & reg::STATUS_FAILSTOP)) h.fail(what + ": STATUS.FAILSTOP clear");
}

// ============================================================================
// Register map from the bus
// ============================================================================
struct RegisterCase {
  uint32_t addr;
  uint32_t ones;  // all-ones pattern that is safe to hold for a few cycles
};

// RW registers guarded by LOCK.CFG. A high water above the buffer or the
// undo log is never written, so those two keep their default fields and set
// only the reserved bits.
std::vector<RegisterCase> cfg_registers() {
  RegisterModel defaults;
  std::vector<RegisterCase> list = {
      {reg::SKEW, 0xffffffff},
      {reg::EPOCH_TIMER, 0xffffffff},
      {reg::FAULT_POLICY, 0xffffffff},
      {reg::CBUF_HW, 0xfc00ff80u | defaults.value(reg::CBUF_HW)},
      {reg::UNDO_HW, 0xfffffc00u | defaults.value(reg::UNDO_HW)},
      {reg::SELFTEST_PERIOD, 0xffffffff},
      {reg::WDT_WINDOW_MIN, 0xffffffff},
      {reg::WDT_WINDOW_MAX, 0xffffffff},
      {reg::CLKMON_WINDOW, 0xffffffff},
      {reg::CLKMON_LOW, 0xffffffff},
      {reg::CLKMON_HIGH, 0xffffffff},
  };
  for (uint32_t n = 0; n < 8; ++n) {
    list.push_back({reg::REGION_BASE + 4 * n, 0xffffffff});
    list.push_back({reg::REGION_LIMIT + 4 * n, 0xffffffff});
  }
  return list;
}

void sweep_reset_values(Harness &h) {
  for (uint32_t addr = 0; addr < 0x200; addr += 4) h.apb_read(addr);
  for (uint32_t addr = 0x200; addr < 0x1000; addr += 0x44) h.apb_read(addr & ~3u);
  h.apb_read(0xffc);
  ApbResult kick = h.apb_read(reg::WDT_KICK, false);
  if (kick.slverr || kick.data) h.fail("WDT_KICK read gave " + hex(kick.data) + (kick.slverr ? " PSLVERR" : ""));
  uint32_t status = read_reg(h, reg::STATUS);
  if (status & (reg::STATUS_MODE | reg::STATUS_FAILSTOP)) h.fail("STATUS " + hex(status) + " in a clean lock run");
  if (!(status & reg::STATUS_FENCE_OPEN)) h.fail("STATUS.FENCE_OPEN clear with the fence open");
  if (status >> STATUS_FAULT_SHIFT & STATUS_FAULT_MASK) h.fail("STATUS.FAULT_COUNT not zero after reset");
  if (read_reg(h, reg::FCU_FIRST)) h.fail("FCU_FIRST not zero after reset");
}

void test_vmd_regmap(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o, 6000);
  Harness h(o, p, default_system(o), argc, argv);
  RegisterModel defaults;
  power_up(h);
  if (!wait_running(h)) return adopt(h, failures);

  // Reset values and unmapped holes
  sweep_reset_values(h);

  // Address bits 1:0 are ignored
  for (uint32_t low = 1; low < 4; ++low) {
    ApbResult got = h.apb_read(reg::ID + low, false);
    if (got.slverr || got.data != defaults.value(reg::ID))
      h.fail("ID read at " + hex(reg::ID + low) + " gave " + hex(got.data) + (got.slverr ? " PSLVERR" : ""));
  }
  h.regs().write(reg::EPOCH_TIMER, 21000, 0xf);
  ApbResult unaligned = h.apb_write(reg::EPOCH_TIMER + 2, 21000, 0xf, false);
  if (unaligned.slverr) h.fail("write to EPOCH_TIMER + 2 gave PSLVERR");
  h.apb_read(reg::EPOCH_TIMER);

  // Every strobe pattern but 4'hF is refused
  for (uint8_t strb = 0; strb < 0xf; ++strb) {
    h.apb_write(reg::EPOCH_TIMER, 0x1000u + strb, strb);
    h.apb_write(reg::REGION_BASE + 4 * (strb % 8), 0x123u + strb, strb);
    h.apb_write(reg::LOCK, 3, strb);
    h.apb_write(reg::FCU_INJECT_HI, 1u << strb, strb);
  }
  h.apb_read(reg::EPOCH_TIMER);
  h.apb_read(reg::LOCK);
  h.apb_read(reg::FCU_INJECT_HI);

  // Read-only and unmapped writes
  static const uint32_t read_only[] = {reg::ID, reg::VERSION, reg::STATUS, reg::FCU_FIRST, reg::EPOCH_COUNT,
                                       reg::STALL_CYCLES, reg::SELFTEST_COUNT, reg::RECOVERY_COUNT,
                                       reg::CLKMON_COUNT, reg::CLOSE_COUNT, reg::CLOSE_COUNT + 16};
  for (uint32_t addr : read_only) h.apb_write(addr, 0xffffffff);
  static const uint32_t holes[] = {0x02c, 0x03c, 0x084, 0x0fc, 0x134, 0x13c, 0x164, 0x17c, 0x1a4, 0x1bc, 0x1c0, 0xffc};
  for (uint32_t addr : holes) h.apb_write(addr, 0xffffffff);

  // Every configuration field, all ones and all zeros
  for (const auto &c : cfg_registers()) {
    uint32_t saved = h.regs().value(c.addr);
    h.apb_write(c.addr, c.ones);
    h.apb_read(c.addr);
    h.apb_write(c.addr, 0);
    h.apb_read(c.addr);
    h.apb_write(c.addr, saved);
  }
  h.apb_write(reg::REGION_BASE, 0xffffffff);
  h.apb_write(reg::REGION_EN, 0xffffffff);
  h.apb_read(reg::REGION_EN);
  h.apb_write(reg::REGION_EN, 0);
  h.apb_write(reg::REGION_BASE, 0);
  h.apb_write(reg::WDT_CTRL, 0xfffffffe);
  h.apb_read(reg::WDT_CTRL);
  h.apb_write(reg::CLKMON_CTRL, 0xffffffff);
  h.apb_read(reg::CLKMON_CTRL);
  h.apb_write(reg::CLKMON_CTRL, 0);

  // Reaction codes read back as written, reserved nibble bits as zero
  for (uint32_t n = 0; n < 8; ++n) {
    uint32_t addr = reg::FCU_REACT + 4 * n;
    for (uint32_t pattern : {0x0u, 0x88888888u, 0x11111111u, 0x22222222u}) {
      h.apb_write(addr, pattern);
      h.apb_read(addr);
    }
    h.apb_write(addr, defaults.value(addr));
  }

  // Every injection bit with every reaction at log
  for (uint32_t n = 0; n < 8; ++n) h.apb_write(reg::FCU_REACT + 4 * n, 0);
  h.apb_write(reg::FCU_INJECT_LO, 0xffffffff);
  h.apb_write(reg::FCU_INJECT_HI, 0xffffffff);
  h.apb_read(reg::FCU_INJECT_LO);
  h.apb_read(reg::FCU_INJECT_HI);
  h.run(10);
  uint64_t all = h.fault_status();
  if (all != ~0ull) h.fail("FCU_STATUS " + hex(all) + " with every source injected");
  if (h.irq() || h.nmi() || h.failstop()) h.fail("o_irq, o_nmi or fail-stop with every reaction at log");

  // A W1C write while the source is still raised leaves the bit set
  h.apb_write(reg::FCU_STATUS_LO, 0xffffffff);
  h.apb_write(reg::FCU_STATUS_HI, 0xffffffff);
  if (h.fault_status() != ~0ull) h.fail("FCU_STATUS bits cleared while their sources are still injected");
  h.apb_write(reg::FCU_INJECT_LO, 0);
  h.apb_write(reg::FCU_INJECT_HI, 0);
  h.run(10);
  h.apb_write(reg::FCU_STATUS_LO, 0x0000ffff);
  h.run(4);
  uint32_t first = read_reg(h, reg::FCU_FIRST);
  if (!(first >> 31)) h.fail("FCU_FIRST.VALID clear with status bits still set");
  h.apb_write(reg::FCU_STATUS_LO, 0xffffffff);
  h.apb_write(reg::FCU_STATUS_HI, 0xffffffff);
  h.run(4);
  if (h.fault_status()) h.fail("FCU_STATUS not clear after W1C of every bit");
  first = read_reg(h, reg::FCU_FIRST);
  if (first >> 31) h.fail("FCU_FIRST " + hex(first) + " with every status bit clear");
  for (uint32_t n = 0; n < 8; ++n) h.apb_write(reg::FCU_REACT + 4 * n, defaults.value(reg::FCU_REACT + 4 * n));

  // SELFTEST_REQ starts one self-test
  uint32_t tests = read_reg(h, reg::SELFTEST_COUNT);
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SELFTEST_REQ);
  h.run(200);
  if (read_reg(h, reg::SELFTEST_COUNT) == tests) h.fail("CTRL.SELFTEST_REQ started no self-test");

  // CTRL: reserved bits and the W1S bits read as zero
  uint32_t ctrl   = h.regs().value(reg::CTRL);
  uint32_t closes = read_reg(h, reg::CLOSE_COUNT + 12);
  h.apb_write(reg::CTRL, 0xffffffe0u | ctrl);
  h.apb_read(reg::CTRL);

  // LOCK: a zero is ignored, each bit sets alone
  h.apb_write(reg::LOCK, 0);
  h.apb_read(reg::LOCK);
  h.apb_write(reg::LOCK, 0xfffffffd);
  h.apb_read(reg::LOCK);
  h.apb_write(reg::LOCK, 0);
  h.apb_read(reg::LOCK);

  // Under LOCK.CFG every L field refuses, F fields and open fields still accept
  for (const auto &c : cfg_registers()) {
    h.apb_write(c.addr, c.ones);
    h.apb_read(c.addr);
  }
  h.apb_write(reg::REGION_EN, 0xff);
  h.apb_write(reg::WDT_CTRL, 1);
  h.apb_write(reg::CLKMON_CTRL, 1);
  h.apb_read(reg::WDT_CTRL);
  h.apb_read(reg::CLKMON_CTRL);
  h.apb_write(reg::FCU_REACT + 28, defaults.value(reg::FCU_REACT + 28) ^ 0x10000000u);
  h.apb_read(reg::FCU_REACT + 28);
  h.apb_write(reg::FCU_REACT + 28, defaults.value(reg::FCU_REACT + 28));
  h.apb_write(reg::CTRL, ctrl | reg::CTRL_LOCK_SRC);
  h.apb_read(reg::CTRL);
  h.apb_write(reg::CTRL, ctrl);
  h.apb_write(reg::CTRL, (ctrl ^ reg::CTRL_SCRUB_EN) | reg::CTRL_CLOSE_REQ);
  h.apb_read(reg::CTRL);
  h.run(40);
  uint32_t closes_now = read_reg(h, reg::CLOSE_COUNT + 12);
  if (closes_now != closes) h.fail("a refused CTRL write under LOCK.CFG started a software close");
  h.apb_write(reg::WDT_KICK, WDT_KEY);

  // Under LOCK.FCU the reaction and injection fields refuse as well
  h.apb_write(reg::LOCK, 2);
  h.apb_read(reg::LOCK);
  for (uint32_t n = 0; n < 8; ++n) h.apb_write(reg::FCU_REACT + 4 * n, 0x44444444);
  h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_CKPT_UE);
  h.apb_write(reg::FCU_INJECT_HI, 1);
  for (uint32_t n = 0; n < 8; ++n) h.apb_read(reg::FCU_REACT + 4 * n);
  h.apb_read(reg::FCU_INJECT_LO);
  h.apb_read(reg::FCU_INJECT_HI);
  h.apb_write(reg::FCU_STATUS_LO, 0);
  h.run(400);
  if (h.failstop() || h.fault_status()) h.fail("a refused write under LOCK.FCU raised a fault");

  // A core-domain reset clears both locks
  h.set_core_reset(true);
  h.run(20);
  h.reset_system_space();
  h.set_core_reset(false);
  h.regs().reset();
  h.release().reset();
  h.clear_checkpoint();
  h.apb_read(reg::LOCK);
  if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
  if (wait_running(h)) {
    sweep_reset_values(h);
    h.apb_write(reg::EPOCH_TIMER, 22000);
    h.apb_read(reg::EPOCH_TIMER);
    h.apb_write(reg::FCU_INJECT_HI, 0);
  }
  h.run(200);
  if (h.failstop()) h.fail("fail-stop during register accesses");
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Every source under every reaction
// ============================================================================
// Log, interrupt and NMI for all 64 sources in one run
void test_vmd_react_levels(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o, 4000);
  Harness h(o, p, default_system(o), argc, argv);
  RegisterModel defaults;
  power_up(h);
  if (!wait_running(h)) return adopt(h, failures);
  uint32_t recoveries = recovery_count(h);
  static const Reaction levels[] = {REACT_LOG, REACT_IRQ, REACT_NMI};
  for (Reaction reaction : levels) {
    for (int s = 0; s < NUM_SRC && !h.failed(); ++s) {
      std::string name = std::string(source_name(s)) + " (" + std::to_string(s) + ") reaction " +
                         std::to_string(int(reaction));
      set_reaction(h, s, reaction);
      set_inject(h, s, true);
      h.run(6);
      uint64_t status = h.fault_status();
      if (status != 1ull << s) h.fail(name + ": FCU_STATUS " + hex(status));
      uint32_t first = read_reg(h, reg::FCU_FIRST);
      if (first != (1u << 31 | uint32_t(s))) h.fail(name + ": FCU_FIRST " + hex(first));
      if (h.irq() != (reaction == REACT_IRQ)) h.fail(name + ": o_irq " + std::to_string(h.irq()));
      if (h.nmi() != (reaction == REACT_NMI)) h.fail(name + ": o_nmi " + std::to_string(h.nmi()));
      if (h.failstop()) h.fail(name + ": fail-stop");
      if (!h.pins_toggling(4)) h.fail(name + ": fail-safe pins stopped");

      // The interrupt lines follow the reaction of a set bit
      if (reaction == REACT_IRQ) {
        set_reaction(h, s, REACT_NMI);
        h.run(3);
        if (h.irq() || !h.nmi()) h.fail(name + ": set bit moved to NMI, o_irq " + std::to_string(h.irq()) +
                                        ", o_nmi " + std::to_string(h.nmi()));
        set_reaction(h, s, REACT_IRQ);
      }

      // A later source leaves FCU_FIRST alone, also once the first is cleared
      int other = (s + 1 + int(o.seed % 7)) % NUM_SRC;
      if (reaction == REACT_LOG && default_reaction(other) != REACT_RECOVER &&
          default_reaction(other) != REACT_FAILSTOP) {
        set_inject(h, other, true);
        h.run(4);
        set_inject(h, s, false);
        h.run(4);
        if (s < 32) h.apb_write(reg::FCU_STATUS_LO, 1u << s);
        else h.apb_write(reg::FCU_STATUS_HI, 1u << (s - 32));
        h.run(2);
        first = read_reg(h, reg::FCU_FIRST);
        if (first != (1u << 31 | uint32_t(s)))
          h.fail(name + ": FCU_FIRST " + hex(first) + " after source " + std::to_string(other) +
                 " was raised and the first bit cleared");
        set_inject(h, other, false);
      }

      set_inject(h, s, false);
      h.run(4);
      clear_status(h);
      h.run(2);
      if (h.irq() || h.nmi()) h.fail(name + ": o_irq or o_nmi high after the clear");
      if (read_reg(h, reg::FCU_FIRST) >> 31) h.fail(name + ": FCU_FIRST.VALID set after the clear");
      uint32_t addr = reg::FCU_REACT + 4 * uint32_t(s / 8);
      h.apb_write(addr, defaults.value(addr));
    }
  }
  if (recovery_count(h) != recoveries) h.fail("a recovery started with no recover reaction configured");
  h.run(200);
  if (h.failstop()) h.fail("fail-stop in the reaction sweep");
  h.check_no_corruption();
  adopt(h, failures);
}

// Fail-stop codes 4 to 7 on sources picked by the seed
void test_vmd_react_failstop(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o, 4000);
  Harness h(o, p, default_system(o), argc, argv);
  Random random(o.seed * 977 + 5);
  for (uint32_t code = 4; code < 8; ++code) {
    int s = o.source >= 0 ? o.source : int(random.below(NUM_SRC));
    power_up(h, [&] { set_reaction(h, s, code); });
    if (!wait_running(h)) break;
    h.run(300 + random.below(500));
    std::string name = std::string(source_name(s)) + " (" + std::to_string(s) + ") code " + std::to_string(code);
    h.apb_read(reg::FCU_REACT + 4 * uint32_t(s / 8));
    uint64_t writes = h.system_beats(0);
    set_inject(h, s, true);
    h.run_until([&] { return h.failstop(); }, 40, "fail-stop");
    check_failstop(h, name);
    uint64_t status = h.fault_status();
    if (!(status >> s & 1)) h.fail(name + ": not in FCU_STATUS " + hex(status));
    if (status & ~(1ull << s)) h.fail(name + ": other sources in FCU_STATUS " + hex(status));
    h.run(200);
    if (h.system_request(0).aw_valid || h.system_request(1).aw_valid || h.system_request(0).ar_valid)
      h.fail(name + ": a system address valid 200 cycles after fail-stop");
    if (h.system_beats(0) > writes + 16 * 8) h.fail(name + ": system traffic went on after fail-stop");
    std::printf("%s: fail-stop\n", name.c_str());
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// Recover on sources picked by the seed, one after another, then the images
void test_vmd_react_recover(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p  = workload(o, 7000);
  Expected expected = reference_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  Random random(o.seed * 613 + 1);
  std::vector<int> sources;
  sources.push_back(o.source >= 0 ? o.source : SRC_EXT0 + int(random.below(32)));
  sources.push_back(22 + int(random.below(10)));
  sources.push_back(int(random.below(22)));
  sources.push_back(SRC_CMP0 + int(random.below(2)));
  power_up(h, [&] {
    h.apb_write(reg::FAULT_POLICY, 0xff07);
    for (int s : sources) set_reaction(h, s, REACT_RECOVER);
  });
  if (wait_running(h)) {
    uint32_t done = 0;
    for (int s : sources) {
      h.run(800 + random.below(1200));
      std::string name = std::string(source_name(s)) + " (" + std::to_string(s) + ")";
      pulse_inject(h, s);
      if (!wait_recovered(h) || h.failstop()) {
        h.fail(name + " with reaction recover: no recovery to a running state");
        break;
      }
      done++;
      uint64_t status = h.fault_status();
      if (!(status >> s & 1)) h.fail(name + ": not in FCU_STATUS " + hex(status));
      if (status & ~(1ull << s)) h.fail(name + ": other sources in FCU_STATUS " + hex(status));
      if (recovery_count(h) != done) h.fail(name + ": RECOVERY_COUNT " + std::to_string(recovery_count(h)));
      if (fault_count(h) != done) h.fail(name + ": FAULT_COUNT " + std::to_string(fault_count(h)));
      if (h.irq() || h.nmi()) h.fail(name + ": o_irq or o_nmi after a recover reaction");
      clear_status(h);
      std::printf("%s: recovery %u at cycle %llu\n", name.c_str(), done, (unsigned long long)h.now());
    }
    if (!h.failstop() && !h.failed()) h.finish(expected, false);
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Fault count thresholds
// ============================================================================
// FAIL_COUNT and CLEAR_EPOCHS from the seed. The expected count follows the
// rule of the specification, with every commit the harness sees.
void test_vmd_fault_count(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o, 30000);
  Harness h(o, p, default_system(o), argc, argv);
  uint32_t limit = o.injections > 0 ? uint32_t(o.injections) : 1 + uint32_t(o.seed % 4);
  uint32_t clear = 2 + uint32_t(o.seed / 4 % 3);
  power_up(h, [&] { h.apb_write(reg::FAULT_POLICY, clear << 8 | limit); });
  std::printf("fault limit %u, clear after %u epochs\n", limit, clear);
  if (!wait_running(h)) return adopt(h, failures);

  uint32_t expected     = 0;
  uint64_t last_commits = h.commits();
  auto recover = [&](const std::string &what) {
    if (h.commits() - last_commits >= clear) expected = 0;
    bool stops        = expected + 1 >= limit;
    uint32_t active   = read_reg(h, reg::STATUS) & STATUS_ACTIVE_CKPT;
    uint64_t commits  = h.commits();
    uint32_t selftest = read_reg(h, reg::SELFTEST_COUNT);
    pulse_inject(h, SRC_CMP1);
    wait_recovered(h);
    if (!stops && h.commits() == commits) {
      if ((read_reg(h, reg::STATUS) & STATUS_ACTIVE_CKPT) != active)
        h.fail(what + ": STATUS.ACTIVE_CKPT changed by a recovery");
      if (read_reg(h, reg::SELFTEST_COUNT) == selftest) h.fail(what + ": SELFTEST_COUNT did not step in a recovery");
    }
    last_commits = h.commits();
    if (stops) {
      check_failstop(h, what + " at count " + std::to_string(expected));
      uint32_t count = fault_count(h);
      if (count != limit) h.fail(what + ": FAULT_COUNT " + std::to_string(count) + " at fail-stop, the limit is " +
                                 std::to_string(limit));
      return false;
    }
    expected++;
    if (h.failstop()) {
      h.fail(what + ": fail-stop at count " + std::to_string(expected) + " below the limit");
      return false;
    }
    uint32_t count = fault_count(h);
    if (count != expected) h.fail(what + ": FAULT_COUNT " + std::to_string(count) + ", expected " +
                                  std::to_string(expected));
    clear_status(h);
    return true;
  };
  auto close = [&] {
    uint64_t before   = h.commits();
    uint32_t status   = read_reg(h, reg::STATUS);
    uint32_t epochs   = read_reg(h, reg::EPOCH_COUNT);
    uint32_t software = read_reg(h, reg::CLOSE_COUNT + 12);
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    h.run_until([&] { return h.commits() > before; }, 20000, "a software close");
    h.run_until([&] { return running(h); }, 2000, "the resume");
    if (h.commits() != before + 1) return;
    uint32_t now = read_reg(h, reg::STATUS);
    if (((now ^ status) & STATUS_ACTIVE_CKPT) == 0) h.fail("STATUS.ACTIVE_CKPT did not change at a commit");
    if (read_reg(h, reg::EPOCH_COUNT) != epochs + 1) h.fail("EPOCH_COUNT did not step at a commit");
    if (read_reg(h, reg::CLOSE_COUNT + 12) < software + 1) h.fail("software CLOSE_COUNT did not step");
  };

  // One recovery, then commits up to the clear
  h.run(1000);
  if (recover("first recovery")) {
    for (uint32_t k = 1; k < clear && !h.failed(); ++k) {
      close();
      uint32_t count = fault_count(h);
      if (h.commits() - last_commits < clear && count != expected)
        h.fail("FAULT_COUNT " + std::to_string(count) + " after " + std::to_string(h.commits() - last_commits) +
               " commits, CLEAR_EPOCHS is " + std::to_string(clear));
    }
    close();
    uint32_t count = fault_count(h);
    std::printf("FAULT_COUNT %u after %llu commits\n", count, (unsigned long long)(h.commits() - last_commits));
    if (count != 0)
      h.fail("FAULT_COUNT " + std::to_string(count) + " after " + std::to_string(h.commits() - last_commits) +
             " commits, CLEAR_EPOCHS is " + std::to_string(clear));
    expected = 0;

    // Recoveries in a row up to the limit
    for (uint32_t k = 0; k < limit + 1 && !h.failed(); ++k) {
      h.run(800);
      if (!recover("recovery " + std::to_string(k + 2))) break;
    }
  }
  if (!h.failstop()) h.fail("no fail-stop at FAULT_POLICY.FAIL_COUNT " + std::to_string(limit));
  std::printf("RECOVERY_COUNT %u at the end\n", recovery_count(h));
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Recover requests at points of a recovery and a close
// ============================================================================
// The filter picks the point: capture, reset, restore, rtest, again.
void test_vmd_recover_point(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p  = workload(o, 6000);
  Expected expected = reference_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  power_up(h, [&] { h.apb_write(reg::FAULT_POLICY, 0xff07); });
  h.check_lines(true);
  if (!wait_running(h)) return adopt(h, failures);
  Random random(o.seed * 71 + 3);
  h.run(1000 + random.below(2000));

  const std::string &point = o.filter;
  uint32_t want            = 2;
  bool placed              = true;
  if (point == "capture") {
    // A close with its save stream under way
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    h.run_until([&] { return h.probe().core_out[1].save_valid; }, 30000, "a checkpoint capture");
    h.run(random.below(40));
    pulse_inject(h, SRC_CMP1);
    want = 1;
  } else {
    pulse_inject(h, SRC_CMP0);
    if (point == "reset") {
      h.run_until([&] { return h.core(0).in_reset(); }, 100, "the recovery reset");
      h.run(2);
      placed = h.core(0).in_reset();
      pulse_inject(h, SRC_CMP1);
      want = 1;
    } else if (point == "restore") {
      h.run_until([&] { return h.probe().core_in[0].rest_valid && !h.core(0).in_reset(); }, 4000,
                  "the restore of the recovery");
      placed = h.probe().core_in[0].rest_valid;
      pulse_inject(h, SRC_CMP1);
    } else if (point == "rtest") {
      h.run_until([&] { return h.core(0).in_reset(); }, 100, "the recovery reset");
      h.run_until([&] { return h.in_selftest(); }, 4000, "the self-test of the recovery");
      h.run(random.below(8));
      placed = h.in_selftest();
      pulse_inject(h, SRC_CMP1);
    } else if (point == "again") {
      wait_recovered(h);
      pulse_inject(h, SRC_CMP1);
    } else {
      h.fail("unknown point " + point);
    }
  }
  if (!placed) h.fail("the second request missed its point of the recovery");
  wait_recovered(h);
  h.run(2000);
  uint64_t status   = h.fault_status();
  uint32_t recovers = recovery_count(h), count = fault_count(h);
  std::printf("%s: RECOVERY_COUNT %u, FAULT_COUNT %u, status %s\n", point.c_str(), recovers, count,
              hex(status).c_str());
  if (h.failstop()) h.fail("fail-stop after recover requests at " + point);
  if (recovers != want) h.fail("RECOVERY_COUNT " + std::to_string(recovers) + ", expected " + std::to_string(want));
  if (count != want) h.fail("FAULT_COUNT " + std::to_string(count) + ", expected " + std::to_string(want));
  if (status >> SRC_SELFTEST & 1) h.fail("SELFTEST raised by a recover request");
  if (status & ~3ull) h.fail("sources other than CMP0 and CMP1 raised: " + hex(status));
  clear_status(h);
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Mode changes at run time
// ============================================================================
bool enter_split(Harness &h) {
  h.expect_split_entry();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  if (!h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) return false;
  h.set_split(true);
  return true;
}

void request_lock(Harness &h, bool from_core1) {
  uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
  h.set_capture_core(from_core1 ? 1 : 0);
  h.apb_write(reg::CTRL, ctrl | (from_core1 ? reg::CTRL_LOCK_SRC : 0));
}

bool enter_lock(Harness &h, bool from_core1) {
  request_lock(h, from_core1);
  if (!h.run_until([&] { return h.core(1).in_reset(); }, 20000, "the lock-entry reset")) return false;
  h.set_split(false);
  bool locked = h.run_until([&] { return running(h) && !(read_reg(h, reg::STATUS) & reg::STATUS_MODE); }, 20000,
                            "lock mode with the fence open");
  h.set_capture_core(0);
  return locked;
}

// Round trips between lock and split mode with traffic on both ports. The
// filter picks the case: trips (lock entry from core 0, images checked),
// core1 (entries from core 1), exit_recover, exit_release, entry_recover and
// after_entry.
void test_vmd_split(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p  = split_program(o, 2000);
  p.bload_pm        = 10;
  p.bstore_pm       = 10;
  Expected expected = reference_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  Random random(o.seed * 37 + 11);
  power_up(h);
  h.check_lines(true);
  if (!wait_running(h)) return adopt(h, failures);
  const std::string &mode = o.filter;
  h.run(1000 + random.below(1000));

  if (mode == "trips" || mode == "core1") {
    for (int trip = 0; trip < 2 && !h.failed(); ++trip) {
      uint32_t epochs = read_reg(h, reg::EPOCH_COUNT);
      if (!enter_split(h)) break;
      uint32_t after_exit = read_reg(h, reg::EPOCH_COUNT);
      if (after_exit != epochs + 1 && after_exit != epochs + 2)
        h.fail("EPOCH_COUNT " + std::to_string(after_exit) + " after a lock exit from " + std::to_string(epochs));
      h.run(1500 + random.below(1500));
      bool from_core1 = mode == "core1" && trip == 1;
      if (!enter_lock(h, from_core1)) break;
      uint32_t status = read_reg(h, reg::STATUS);
      if (status & reg::STATUS_MODE) h.fail("STATUS.MODE set in lock mode");
      if (h.lines().split()) h.fail("line checker still in split mode after the lock entry");
      h.run(1000 + random.below(1000));
      if (uint64_t faults = h.fault_status()) h.fail("fault status " + hex(faults) + " after a round trip");
      std::printf("round trip %d: EPOCH_COUNT %u at cycle %llu\n", trip, read_reg(h, reg::EPOCH_COUNT),
                  (unsigned long long)h.now());
    }
    if (recovery_count(h) != 0) h.fail("a recovery in fault-free mode changes");
    if (mode == "trips" && !h.failed()) {
      h.finish(expected, true);
    } else if (!h.failed()) {
      h.run_until([&] { return h.core(0).finished() || h.failstop(); }, 40 * 2000 + 200000, "the end of the program");
      if (h.failstop()) h.fail("fail-stop after a lock entry from core 1");
    }
  } else if (mode == "exit_recover") {
    // Recover request after the exit has halted the cores
    uint32_t before = recovery_count(h);
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    h.run_until([&] { return h.core(0).halted(); }, 20000, "the halt of the lock exit");
    h.run(random.below(6));
    pulse_inject(h, SRC_CMP1);
    h.run_until([&] { return h.failstop(); }, 200, "fail-stop for a recover request in a lock exit");
    check_failstop(h, "recover request in a lock exit");
    std::printf("recover request in a lock exit: fail-stop %d, RECOVERY_COUNT %u\n", h.failstop(), recovery_count(h));
    if (recovery_count(h) != before) h.fail("a recover request in a lock exit ran a recovery");
  } else if (mode == "exit_release") {
    // Recover request after the exit's commit, while the last writes drain
    uint32_t before  = recovery_count(h);
    uint64_t commits = h.commits();
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    h.run_until([&] { return h.commits() > commits; }, 20000, "the commit of the lock exit");
    // The clear window never ends in a resume after this fail-stop, so the
    // lines are not checked against it.
    h.check_lines(false);
    pulse_inject(h, SRC_CMP1);
    h.run_until([&] { return h.failstop(); }, 200, "fail-stop for a recover request after the exit commit");
    check_failstop(h, "recover request after the lock-exit commit");
    if (recovery_count(h) != before) h.fail("a recover request after the lock-exit commit ran a recovery");
  } else if (mode == "entry_recover" || mode == "after_entry") {
    if (enter_split(h)) {
      h.run(1500 + random.below(1000));
      uint32_t before  = recovery_count(h);
      uint64_t commits = h.commits();
      request_lock(h, false);
      if (mode == "entry_recover") {
        h.run_until([&] { return h.core(0).halted() && h.core(1).halted(); }, 20000, "the halt of the lock entry");
        h.run(random.below(4));
        if (h.commits() != commits) h.fail("the lock entry committed before its cores were seen halted");
        pulse_inject(h, SRC_CMP1);
        h.run_until([&] { return h.failstop(); }, 200, "fail-stop for a recover request in a lock entry");
        check_failstop(h, "recover request in a lock entry");
        std::printf("recover request in a lock entry: fail-stop %d, RECOVERY_COUNT %u\n", h.failstop(),
                    recovery_count(h));
        if (recovery_count(h) != before) h.fail("a recover request in a lock entry ran a recovery");
      } else {
        // Just after the entry's commit the request is an ordinary recovery
        h.run_until([&] { return h.commits() > commits; }, 20000, "the commit of the lock entry");
        h.run_until([&] { return h.core(1).in_reset(); }, 200, "the lock-entry reset");
        h.set_split(false);
        uint64_t entry_reset = h.now(), discard = 0, hold = 0, mode = 0;
        h.set_observer([&] {
          if (!discard && h.probe().discard) discard = h.now();
          if (!hold && h.probe().core_in[1].irq_hold) hold = h.now();
        });
        pulse_inject(h, SRC_CMP1);
        uint64_t split_seen = 0;
        while (!mode && h.now() < entry_reset + 100) {
          if (!(read_reg(h, reg::STATUS) & reg::STATUS_MODE)) mode = h.now();
          else split_seen = h.now();
        }
        h.set_observer({});
        std::printf("lock-entry reset at cycle %llu, recovery start %llu, core 1 hold %llu, STATUS.MODE clear by %llu\n",
                    (unsigned long long)entry_reset, (unsigned long long)discard, (unsigned long long)hold,
                    (unsigned long long)mode);
        // A read that ends 3 cycles after the hold rose sampled the mode after it.
        if (hold && split_seen >= hold + 3)
          h.fail("hold line high from cycle " + std::to_string(hold) + " while STATUS.MODE still read split mode at " +
                 std::to_string(split_seen));
        h.run_until([&] { return (running(h) && !(read_reg(h, reg::STATUS) & reg::STATUS_MODE)) || h.failstop(); },
                    20000, "lock mode after a recovery in the entry");
        h.set_capture_core(0);
        if (h.failstop()) h.fail("fail-stop for a recover request after the lock-entry commit");
        if (recovery_count(h) != before + 1)
          h.fail("RECOVERY_COUNT " + std::to_string(recovery_count(h)) + " after a recover request following the "
                 "lock-entry commit, expected " + std::to_string(before + 1));
        clear_status(h);
        if (!h.failstop()) h.finish(expected, false);
      }
    }
  } else {
    h.fail("unknown case " + mode);
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Recover requests around a commit, skew changes and a held undo log
// ============================================================================
// The request is written a few cycles after core 0's last save word, so
// that by the seed it meets the compare of the last words, the commit or
// the resume.
void test_vmd_recover_commit(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p  = workload(o, 6000);
  Expected expected = reference_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  power_up(h, [&] { h.apb_write(reg::FAULT_POLICY, 0xff07); });
  h.check_lines(true);
  if (!wait_running(h)) return adopt(h, failures);
  Random random(o.seed * 19 + 2);
  uint32_t recoveries = 0;
  for (int k = 0; k < 3 && !h.failed() && !h.failstop(); ++k) {
    h.run(600 + random.below(600));
    uint64_t commits = h.commits();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    if (!h.run_until([&] { return h.probe().core_out[0].save_valid && h.probe().core_out[0].save_last &&
                                  h.probe().core_in[0].save_ready; },
                     20000, "the last save word of core 0"))
      break;
    uint32_t offset = random.below(uint32_t(h.options.skew) + 8);
    h.run(offset);
    uint64_t at = h.now();
    pulse_inject(h, SRC_CMP0);
    recoveries++;
    wait_recovered(h);
    std::printf("request %u cycles after the last save word (cycle %llu): %s\n", offset, (unsigned long long)at,
                h.commits() > commits ? "after the commit" : "before the commit");
    if (h.failstop()) h.fail("fail-stop for a recover request near a commit");
    if (recovery_count(h) != recoveries)
      h.fail("RECOVERY_COUNT " + std::to_string(recovery_count(h)) + ", expected " + std::to_string(recoveries));
    clear_status(h);
  }
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  adopt(h, failures);
}

// A new SKEW is taken at the restart of the next recovery
void test_vmd_skew_change(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p  = workload(o, 6000);
  Expected expected = reference_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  power_up(h);
  if (!wait_running(h)) return adopt(h, failures);
  if (h.measured_skew() != h.options.skew) h.fail("skew " + std::to_string(h.measured_skew()) + " at start-up");
  Random random(o.seed * 5 + 9);
  for (int k = 0; k < 2 && !h.failed(); ++k) {
    int skew = (h.options.skew + 1 + int(random.below(3))) % 4;
    h.run(800 + random.below(800));
    h.apb_write(reg::SKEW, uint32_t(skew));
    h.run(600);
    if (h.measured_skew() != h.options.skew) h.fail("SKEW taken before a restart");
    pulse_inject(h, SRC_CMP1);
    h.run_until([&] { return h.core(0).in_reset(); }, 200, "the recovery reset");
    h.options.skew = skew;
    if (!wait_recovered(h) || h.failstop()) {
      h.fail("no recovery after a change of SKEW");
      break;
    }
    std::printf("skew %lld after the recovery, %d written\n", (long long)h.measured_skew(), skew);
    if (h.measured_skew() != skew)
      h.fail("core 1 left reset " + std::to_string(h.measured_skew()) + " cycles after core 0 in the recovery, "
             "SKEW is " + std::to_string(skew));
    clear_status(h);
  }
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  adopt(h, failures);
}

// UNDO_HW above the log size, so that a full log holds the TCM writes until
// the timer closes the epoch, then a recovery with the log full
void test_vmd_undo_full(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p  = workload(o, 3000);
  p.cold_words      = LARGE_FOOTPRINT;
  p.tcm_16ths       = 16;
  p.hot_16ths       = 2;
  p.store_pm        = 450;
  p.load_pm         = 150;
  p.device_pm       = 0;
  Expected expected = reference_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  power_up(h, [&] {
    h.apb_write(reg::UNDO_HW, 1023);
    h.apb_write(reg::EPOCH_TIMER, 6000);
  });
  if (!wait_running(h)) return adopt(h, failures);
  uint32_t peak = 0;
  h.run_until([&] { return h.probe().undo_count >= 510; }, 20000, "a full undo log");
  for (int k = 0; k < 200; ++k) {
    h.cycle();
    peak = std::max(peak, h.probe().undo_count);
  }
  std::printf("undo log at %u entries\n", peak);
  if (peak > 512) h.fail("undo log above 512 entries: " + std::to_string(peak));
  pulse_inject(h, SRC_CMP1);
  if (!wait_recovered(h) || h.failstop()) h.fail("no recovery with a full undo log");
  if (recovery_count(h) != 1) h.fail("RECOVERY_COUNT " + std::to_string(recovery_count(h)));
  if (read_reg(h, reg::CLOSE_COUNT + 8)) h.fail("an undo-log high-water close with UNDO_HW above the log");
  clear_status(h);
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  adopt(h, failures);
}

// Short epochs, low high-water marks and frequent self-tests, with recover
// requests at random cycles
void test_vmd_stress(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p  = workload(o, 1500);
  p.bstore_pm       = 20;
  p.bload_pm        = 10;
  Expected expected = reference_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  Random random(o.seed * 131 + 17);
  static const uint32_t periods[] = {0, 84, 150, 700};
  uint32_t timer  = 250 + random.below(400);
  uint32_t period = periods[random.below(4)];
  uint32_t bursts = 2 + random.below(20), beats = 16 + random.below(200), undo = 8 + random.below(200);
  power_up(h, [&] {
    h.apb_write(reg::FAULT_POLICY, 0xff07);
    h.apb_write(reg::EPOCH_TIMER, timer);
    h.apb_write(reg::SELFTEST_PERIOD, period);
    h.apb_write(reg::CBUF_HW, beats << 16 | bursts);
    h.apb_write(reg::UNDO_HW, undo);
  });
  std::printf("timer %u, self-test period %u, high water %u bursts %u beats %u undo entries\n", timer, period, bursts,
              beats, undo);
  h.check_lines(true);
  if (!wait_running(h, 20000)) return adopt(h, failures);
  uint32_t recoveries = 0;
  for (int k = 0; k < 4 && !h.failed() && !h.failstop(); ++k) {
    h.run(300 + random.below(1500));
    pulse_inject(h, int(random.below(2)));
    recoveries++;
    if (!wait_recovered(h, 20000) || h.failstop()) h.fail("no recovery " + std::to_string(recoveries));
    clear_status(h);
  }
  uint32_t counted = recovery_count(h);
  if (counted != recoveries)
    h.fail("RECOVERY_COUNT " + std::to_string(counted) + ", expected " + std::to_string(recoveries));
  std::printf("%llu commits, %u recoveries\n", (unsigned long long)h.commits(), counted);
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Watchdog and clock monitor at their limits
// ============================================================================
// Kicks a few reference cycles inside each limit pass, a few outside fail.
// The margin covers the crossing of each kick (up to five reference cycles).
void test_vmd_wdt_limits(const Options &o, int argc, char **argv, Failures &failures) {
  constexpr uint32_t MIN    = 300;
  constexpr uint32_t MAX    = 700;
  constexpr uint32_t MARGIN = 12;
  ProgramConfig p = workload(o, 30000);
  Options nominal = o;
  nominal.ref_period = NOMINAL_REF_PS;
  Harness h(nominal, p, default_system(o), argc, argv);
  power_up(h);
  h.run(100);
  if (!wait_running(h)) return adopt(h, failures);
  set_reaction(h, SRC_WDT, REACT_IRQ);

  // Disarmed, no value written to WDT_KICK raises the alarm
  h.apb_write(reg::WDT_KICK, WDT_KEY ^ 0x100);
  h.apb_write(reg::WDT_KICK, WDT_KEY);
  h.apb_write(reg::WDT_KICK, 0);
  h.run(core_cycles(20));
  if (h.fault_status() >> SRC_WDT & 1) h.fail("WDT raised by writes to WDT_KICK while disarmed");

  h.apb_write(reg::WDT_WINDOW_MIN, MIN);
  h.apb_write(reg::WDT_WINDOW_MAX, MAX);
  h.apb_write(reg::WDT_CTRL, 1);
  uint64_t last = h.now();
  auto kick_at = [&](uint32_t ref_cycles) {
    uint64_t at = last + core_cycles(ref_cycles);
    if (at > h.now()) h.run(at - h.now());
    last = h.now();
    h.apb_write(reg::WDT_KICK, WDT_KEY);
  };
  auto quiet = [&](const std::string &what) {
    h.run(core_cycles(10));
    if (h.fault_status() >> SRC_WDT & 1) h.fail("WDT raised by " + what);
  };

  kick_at(MIN + MARGIN);
  quiet("a kick just after WDT_WINDOW_MIN");
  kick_at(MAX - MARGIN);
  quiet("a kick just before WDT_WINDOW_MAX");
  kick_at(MIN + MARGIN);
  quiet("a second kick just after WDT_WINDOW_MIN");
  kick_at(MIN - MARGIN);
  h.run(core_cycles(10));
  if (!(h.fault_status() >> SRC_WDT & 1)) h.fail("no WDT for a kick just before WDT_WINDOW_MIN");
  if (!h.irq()) h.fail("o_irq low with WDT set (reaction interrupt)");

  // Disarm, clear and arm again: no kick until just past WDT_WINDOW_MAX
  h.apb_write(reg::WDT_CTRL, 0);
  h.run(core_cycles(16));
  h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_WDT);
  h.apb_write(reg::WDT_CTRL, 1);
  last = h.now();
  h.run(core_cycles(MAX - MARGIN));
  if (h.fault_status() >> SRC_WDT & 1) h.fail("WDT raised before WDT_WINDOW_MAX");
  h.run(core_cycles(2 * MARGIN));
  if (!(h.fault_status() >> SRC_WDT & 1)) h.fail("no WDT just after WDT_WINDOW_MAX without a kick");

  // WDT_WINDOW_MIN of zero takes a kick at once
  h.apb_write(reg::WDT_CTRL, 0);
  h.apb_write(reg::WDT_WINDOW_MIN, 0);
  h.run(core_cycles(16));
  h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_WDT);
  h.apb_write(reg::WDT_CTRL, 1);
  h.run(core_cycles(MARGIN));
  h.apb_write(reg::WDT_KICK, WDT_KEY);
  h.run(core_cycles(MARGIN));
  h.apb_write(reg::WDT_KICK, WDT_KEY);
  quiet("kicks with WDT_WINDOW_MIN zero");
  h.apb_write(reg::WDT_CTRL, 0);
  h.run(core_cycles(16));
  clear_status(h);
  if (h.failstop()) h.fail("fail-stop in the watchdog test");
  h.check_no_corruption();
  adopt(h, failures);
}

// Limits placed around the measured count of the nominal clock
void test_vmd_clkmon_limits(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = workload(o, 30000);
  Options nominal = o;
  nominal.ref_period = NOMINAL_REF_PS;
  Harness h(nominal, p, default_system(o), argc, argv);
  power_up(h);
  h.run(100);
  if (!wait_running(h)) return adopt(h, failures);
  constexpr uint32_t WINDOW = 100;
  uint64_t window_cycles    = core_cycles(WINDOW);
  set_reaction(h, SRC_CLKMON, REACT_IRQ);
  h.apb_write(reg::CLKMON_WINDOW, WINDOW);
  h.apb_write(reg::CLKMON_CTRL, 1);
  h.run(4 * window_cycles);
  uint32_t count = read_reg(h, reg::CLKMON_COUNT);
  std::printf("CLKMON_COUNT %u over %u reference cycles, %llu expected\n", count, WINDOW,
              (unsigned long long)window_cycles);
  if (count + 2 < window_cycles || count > window_cycles + 2)
    h.fail("CLKMON_COUNT " + std::to_string(count) + ", expected about " + std::to_string(window_cycles));
  clear_status(h);

  struct Limits {
    uint32_t low, high;
    bool alarm;
  };
  uint32_t c = uint32_t(window_cycles);
  const Limits cases[] = {{c - 2, c + 2, false}, {c - 2, c - 2, true}, {c + 3, c + 8, true},
                          {c - 8, c - 3, true},  {c - 2, c + 2, false}};
  for (const auto &limits : cases) {
    h.apb_write(reg::CLKMON_LOW, limits.low);
    h.apb_write(reg::CLKMON_HIGH, limits.high);
    h.run(3 * window_cycles);
    clear_status(h);
    h.run(3 * window_cycles);
    uint64_t status = h.fault_status();
    bool raised     = status >> SRC_CLKMON & 1;
    std::printf("limits [%u, %u]: CLKMON %d, count %u\n", limits.low, limits.high, raised,
                read_reg(h, reg::CLKMON_COUNT));
    if (raised != limits.alarm)
      h.fail("CLKMON " + std::string(raised ? "raised" : "not raised") + " with limits [" +
             std::to_string(limits.low) + ", " + std::to_string(limits.high) + "] around a count of " +
             std::to_string(c));
    if (status & ~(1ull << SRC_CLKMON)) h.fail("sources other than CLKMON raised: " + hex(status));
  }
  h.apb_write(reg::CLKMON_CTRL, 0);
  h.run(core_cycles(16));
  clear_status(h);
  h.run(20);
  if (h.irq()) h.fail("o_irq high after the clock monitor was disabled and cleared");
  if (h.failstop()) h.fail("fail-stop in the clock monitor test");
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct VmdRegistrar {
  VmdRegistrar() {
    auto &r                 = test_registry();
    r["vmd_regmap"]         = test_vmd_regmap;
    r["vmd_react_levels"]   = test_vmd_react_levels;
    r["vmd_react_failstop"] = test_vmd_react_failstop;
    r["vmd_react_recover"]  = test_vmd_react_recover;
    r["vmd_fault_count"]    = test_vmd_fault_count;
    r["vmd_recover_point"]  = test_vmd_recover_point;
    r["vmd_split"]          = test_vmd_split;
    r["vmd_recover_commit"] = test_vmd_recover_commit;
    r["vmd_skew_change"]    = test_vmd_skew_change;
    r["vmd_undo_full"]      = test_vmd_undo_full;
    r["vmd_stress"]         = test_vmd_stress;
    r["vmd_wdt_limits"]     = test_vmd_wdt_limits;
    r["vmd_clkmon_limits"]  = test_vmd_clkmon_limits;
  }
} vmd_registrar;

}  // namespace
