// ============================================================================
// tests_ports_ref.cpp  Reference-domain resets, core resets and zero marks
// ============================================================================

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

// Default clock-monitor window of 500 reference cycles. It holds 4,249.9
// periods of the harness's 2,353 ps core clock, so a count is 4,250 +/- 1.
constexpr uint32_t COUNT_LOW  = 4249;
constexpr uint32_t COUNT_HIGH = 4251;
constexpr uint64_t WINDOW_REF = 500;

constexpr uint64_t QUIET_REF_CYCLES = 300;
constexpr uint64_t STALL_LIMIT      = 5000;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig workload(const Options &o, uint32_t ops) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : ops;
  return p;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

void set_reaction(Harness &h, int source, Reaction reaction) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | uint32_t(reaction) << shift);
}

// The core domain sees the end of the power-up reference reset a few
// reference cycles late, and until then the reference registers end with
// PSLVERR, so the configuration waits.
void start(Harness &h, const std::function<void()> &configure) {
  power_up(h, [&] {
    h.run(100);
    if (configure) configure();
  });
}

bool wait_running(Harness &h) {
  bool ok = h.run_until([&] {
    if (!h.fence_open()) return false;
    for (int c = 0; c < h.core_count(); ++c)
      if (h.core(c).pc() == 0) return false;
    return true;
  }, 4000, "start-up with the fence open");
  if (ok && h.fault_status()) h.fail("fault status " + hex(h.fault_status()) + " after start-up");
  return ok;
}

// Reset lengths are counted in edges of the reset's own clock.
void ref_reset(Harness &h, uint64_t ref_cycles) {
  h.set_ref_reset(true);
  uint64_t until = h.ref_cycles() + ref_cycles;
  while (h.ref_cycles() < until) h.cycle();
  h.set_ref_reset(false);
}

void core_reset(Harness &h, uint64_t cycles) {
  h.set_core_reset(true);
  h.run(cycles);
  h.reset_system_space();
  h.set_core_reset(false);
  h.regs().reset();
  h.release().reset();
  h.clear_checkpoint();
}

// First cycle at which each reaction output was seen high
struct PinWatch {
  uint64_t nmi      = 0;
  uint64_t irq      = 0;
  uint64_t failstop = 0;
};

void watch_pins(Harness &h, PinWatch &watch) {
  watch = PinWatch();
  h.set_observer([&h, &watch] {
    if (h.nmi() && !watch.nmi) watch.nmi = h.now();
    if (h.irq() && !watch.irq) watch.irq = h.now();
    if (h.failstop() && !watch.failstop) watch.failstop = h.now();
  });
}

int parse_number(Harness &h, const std::string &text, int fallback) {
  if (text.empty()) return fallback;
  char *end  = nullptr;
  long value = std::strtol(text.c_str(), &end, 10);
  if (*end || value < 0) {
    h.fail("'" + text + "' in the filter is not a number");
    return fallback;
  }
  return int(value);
}

// ----------------------------------------------------------------------------
// Reference reset with the clock monitor enabled
// ----------------------------------------------------------------------------
// The reset is held for --filter reference cycles (20 when not given) at a
// seed-dependent point of a window, in mid-traffic. CLKMON_COUNT and the
// fault status are read in the first cycle after it and then every 64 cycles
// for three windows. A count read while the core domain still sees the
// reference reset may end with PSLVERR, and the count may read 0 until the
// first window after the reset completes.
void test_ref_reset_clkmon(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = workload(o, 5000);
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, default_system(o), argc, argv);
  int length = parse_number(h, o.filter, 20);
  PinWatch pins;
  start(h, [&] { h.apb_write(reg::CLKMON_CTRL, 1); });

  uint64_t reset_end = 0;
  auto check_count   = [&](const ApbResult &r, bool &settled, bool &counted, std::vector<uint32_t> &seen) {
    if (r.slverr) {
      if (settled) h.fail("CLKMON_COUNT read ended with PSLVERR " + std::to_string(h.now() - reset_end) +
                          " cycles after the reference reset");
      return;
    }
    settled = true;
    if (r.data == 0 && !counted) return;
    counted = true;
    if (seen.empty() || seen.back() != r.data) seen.push_back(r.data);
    if (r.data < COUNT_LOW || r.data > COUNT_HIGH)
      h.fail("CLKMON_COUNT " + std::to_string(r.data) + ", expected " + std::to_string(COUNT_LOW) + " to " +
             std::to_string(COUNT_HIGH) + ", " + std::to_string(h.now() - reset_end) +
             " cycles after the reference reset");
  };
  auto check_status = [&](uint32_t status) {
    if (status >> SRC_CLKMON & 1)
      h.fail("CLKMON raised " + std::to_string(h.now() - reset_end) + " cycles after the reference reset");
  };

  if (wait_running(h)) {
    // Counts before the reset
    bool settled = true, counted = false;
    std::vector<uint32_t> before;
    uint64_t limit = h.now() + 2 * WINDOW_REF * 9;
    while (!counted && h.now() < limit) {
      h.run(64);
      check_count(h.apb_read(reg::CLKMON_COUNT, false), settled, counted, before);
    }
    if (!counted) h.fail("CLKMON_COUNT still 0 two windows after the monitor was enabled");
    if (counted) std::printf("CLKMON_COUNT before the reset: %u\n", before.back());
    h.run(64 + o.seed * 977 % 4250);
    if (h.core(0).finished()) h.fail("the program ended before the reference reset, lengthen it");

    watch_pins(h, pins);
    ref_reset(h, uint64_t(length));
    reset_end = h.now();

    // First cycle after the reset
    ApbResult first  = h.apb_read(reg::CLKMON_COUNT, false);
    uint32_t  status = read_reg(h, reg::FCU_STATUS_LO);
    std::printf("reference reset of %d cycles ended at cycle %llu, CLKMON_COUNT then %s%s, FCU_STATUS_LO %s\n",
                length, (unsigned long long)reset_end, std::to_string(first.data).c_str(),
                first.slverr ? " PSLVERR" : "", hex(status).c_str());
    settled = false;
    counted = false;
    std::vector<uint32_t> after;
    check_count(first, settled, counted, after);
    check_status(status);

    // Three windows after the reset
    uint64_t until = h.ref_cycles() + 3 * WINDOW_REF + 40;
    while (h.ref_cycles() < until && !h.failed()) {
      h.run(64);
      check_count(h.apb_read(reg::CLKMON_COUNT, false), settled, counted, after);
      check_status(read_reg(h, reg::FCU_STATUS_LO));
    }
    std::string counts;
    for (uint32_t c : after) counts += " " + std::to_string(c);
    std::printf("CLKMON_COUNT after the reset:%s\n", counts.c_str());
    if (!counted) h.fail("no window count in the three windows after the reference reset");

    uint64_t raised = h.fault_status();
    if (!(raised >> SRC_REF_RST & 1)) h.fail("REF_RST not raised by the reference reset");
    if (raised & ~(1ull << SRC_REF_RST)) h.fail("sources other than REF_RST raised: " + hex(raised));
    if (pins.failstop) h.fail("fail-stop " + std::to_string(pins.failstop - reset_end) +
                              " cycles after the reference reset");
    if (pins.nmi) h.fail("o_nmi high " + std::to_string(pins.nmi - reset_end) + " cycles after the reference reset");
    if (!h.irq()) h.fail("o_irq low with REF_RST set");

    if (!h.failstop()) {
      h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_REF_RST);
      h.finish(expected, true);
    }
  }
  h.set_observer({});
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Core reset after a watchdog or clock-monitor alarm
// ----------------------------------------------------------------------------
// --filter wdt:N[:P] or clkmon:N[:P]. The alarm is raised with reaction log,
// then i_rst_n is held low for N cycles, starting P cycles after a reference
// edge. The defaults that the reset loads keep
// both monitors disabled, so no source, interrupt, NMI or fail-stop may
// follow for 300 reference cycles, nor while the program runs again.
void test_core_reset_alarm(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = workload(o, 1500);
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, default_system(o), argc, argv);
  size_t colon     = o.filter.find(':');
  size_t second    = colon == std::string::npos ? colon : o.filter.find(':', colon + 1);
  std::string unit = o.filter.substr(0, colon);
  int length = parse_number(h, colon == std::string::npos ? "" : o.filter.substr(colon + 1, second - colon - 1), 16);
  int phase  = parse_number(h, second == std::string::npos ? "" : o.filter.substr(second + 1), 7);
  bool wdt         = unit == "wdt";
  if (!wdt && unit != "clkmon") h.fail("filter '" + o.filter + "' names neither wdt nor clkmon");
  int source = wdt ? SRC_WDT : SRC_CLKMON;
  PinWatch pins;
  start(h, {});

  if (!h.failed() && wait_running(h)) {
    set_reaction(h, source, REACT_LOG);
    if (wdt) {
      h.apb_write(reg::WDT_WINDOW_MAX, 30);
      h.apb_write(reg::WDT_CTRL, 1);
    } else {
      h.apb_write(reg::CLKMON_WINDOW, 40);
      h.apb_write(reg::CLKMON_LOW, 10);
      h.apb_write(reg::CLKMON_HIGH, 20);
      h.apb_write(reg::CLKMON_CTRL, 1);
    }
    bool     raised = false;
    uint64_t limit  = h.now() + 4000;
    while (!raised && h.now() < limit) {
      h.run(16);
      raised = (read_reg(h, reg::FCU_STATUS_LO) >> source & 1) != 0;
    }
    std::string name = source_name(source);
    if (!raised) h.fail(name + " not raised within 4,000 cycles");
    if (raised && (h.nmi() || h.failstop())) h.fail(name + " with reaction log drove o_nmi or fail-stop");

    if (raised) {
      // The reset starts about one cycle before a reference edge (7 cycles
      // after one by default), where the alarm falls latest in the reference
      // domain. The phase is the third filter field.
      uint64_t edge = h.ref_cycles();
      while (h.ref_cycles() == edge) h.cycle();
      h.run(uint64_t(phase));
      core_reset(h, uint64_t(length));
      uint64_t reset_end = h.now();
      watch_pins(h, pins);
      if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));

      // A few hundred reference cycles after the reset
      uint64_t until    = h.ref_cycles() + QUIET_REF_CYCLES;
      uint64_t first_lo = 0, first_status = 0, at = 0;
      while (h.ref_cycles() < until) {
        uint32_t lo = read_reg(h, reg::FCU_STATUS_LO);
        uint32_t hi = read_reg(h, reg::FCU_STATUS_HI);
        uint32_t st = read_reg(h, reg::STATUS);
        if ((lo || hi || (st & reg::STATUS_FAILSTOP)) && !at) {
          at           = h.now() - reset_end;
          first_lo     = lo | uint64_t(hi) << 32;
          first_status = st;
        }
        h.run(10);
      }
      std::printf("core reset of %d cycles ended at cycle %llu\n", length, (unsigned long long)reset_end);
      if (at)
        h.fail("FCU_STATUS " + hex(first_lo) + ", STATUS " + hex(first_status) + " " + std::to_string(at) +
               " cycles after a core reset of " + std::to_string(length) + " cycles");
      if (pins.nmi) h.fail("o_nmi high " + std::to_string(pins.nmi - reset_end) + " cycles after the core reset");
      if (pins.failstop)
        h.fail("fail-stop " + std::to_string(pins.failstop - reset_end) + " cycles after the core reset");
      if (pins.irq) h.fail("o_irq high " + std::to_string(pins.irq - reset_end) + " cycles after the core reset");

      // Defaults after the reset
      h.apb_read(reg::WDT_CTRL);
      h.apb_read(reg::CLKMON_CTRL);
      h.apb_read(reg::WDT_WINDOW_MAX);
      h.apb_read(reg::CLKMON_WINDOW);

      if (!h.failstop()) {
        h.finish(expected, true);
        uint64_t late = h.fault_status();
        if (late) h.fail("fault status " + hex(late) + " at the end of the program after the core reset");
      }
    }
  }
  h.set_observer({});
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// High-water marks of 0
// ----------------------------------------------------------------------------
// --filter bursts, beats or undo, with :N for a mark other than 0. The mark is
// written while the cores store, and a mark of 0 must act as a mark of 1: a
// store enters the empty buffer or log, and the program runs to its end with
// the images of the ideal run. At a mark of 1 the harness run of 600
// operations ends within 8.3 times the ideal run's cycles, so the end is
// required within 12 times plus 10,000 cycles. An epoch close that frees
// nothing and takes no store in shows as a stall or a far slower run.
void test_mark_zero(const Options &o, int argc, char **argv, Failures &failures) {
  size_t colon          = o.filter.find(':');
  std::string field     = o.filter.substr(0, colon);
  ProgramConfig program = workload(o, 600);
  if (field != "undo") program.tcm_16ths = 8;
  Expected expected = reference_run(program, failures);
  Harness h(o, program, default_system(o), argc, argv);
  uint32_t mark  = colon == std::string::npos ? 0 : uint32_t(parse_number(h, o.filter.substr(colon + 1), 0));
  uint32_t marks = h.regs().value(reg::CBUF_HW);
  uint32_t addr  = reg::CBUF_HW, value = mark;
  if (field == "bursts")
    value = (marks & ~0x7fu) | mark;
  else if (field == "beats")
    value = (marks & ~(0x3ffu << 16)) | mark << 16;
  else if (field == "undo")
    addr = reg::UNDO_HW;
  else
    h.fail("filter '" + o.filter + "' names none of bursts, beats and undo");
  start(h, {});

  if (!h.failed() && wait_running(h)) {
    h.run(1000 + o.seed * 389 % 1000);
    h.apb_write(addr, value);
    std::printf("%s written with %s at cycle %llu\n", addr == reg::UNDO_HW ? "UNDO_HW" : "CBUF_HW",
                hex(value).c_str(), (unsigned long long)h.now());

    uint64_t limit   = 12 * expected.cycles + 10000;
    uint64_t last_pc = h.core(0).pc(), last_change = h.now();
    bool     stalled = false;
    while (!h.core(0).finished() && !stalled && h.now() < limit) {
      h.cycle();
      if (h.core(0).pc() != last_pc) {
        last_pc     = h.core(0).pc();
        last_change = h.now();
      }
      stalled = h.now() - last_change > STALL_LIMIT;
    }
    static const char *causes[5] = {"timer", "commit buffer", "undo log", "software", "non-idempotent"};
    std::string closes;
    for (uint32_t c = 0; c < 5; ++c)
      closes += std::string(c ? ", " : "") + causes[c] + " " + std::to_string(read_reg(h, reg::CLOSE_COUNT + 4 * c));
    std::printf("cycle %llu, closes by %s\n", (unsigned long long)h.now(), closes.c_str());
    if (!h.core(0).finished()) {
      std::string what = stalled ? "core 0 stalled at pc " + std::to_string(last_pc) + " for " +
                                       std::to_string(STALL_LIMIT) + " cycles"
                                 : "program not ended by cycle " + std::to_string(limit) + ", core 0 at pc " +
                                       std::to_string(last_pc);
      h.fail(what + ", closes by " + closes + ", fault status " + hex(h.fault_status()));
    } else {
      h.finish(expected, true);
      uint64_t status = h.fault_status();
      if (status) h.fail("fault status " + hex(status) + " at the end of the program");
    }
  }
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

struct PortsRefRegistrar {
  PortsRefRegistrar() {
    auto &r               = test_registry();
    r["ref_reset_clkmon"] = test_ref_reset_clkmon;
    r["core_reset_alarm"] = test_core_reset_alarm;
    r["mark_zero"]        = test_mark_zero;
  }
} ports_ref_registrar;

}  // namespace
