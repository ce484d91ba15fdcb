// ============================================================================
// tests_tmr3.cpp  Top tests of the triple-core build
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "svdpi.h"
#include "test_common.h"

extern "C" int tb_vote_force(int point, int position, int enable) __attribute__((weak));

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// ----------------------------------------------------------------------------
// Programs and references
// ----------------------------------------------------------------------------
ProgramConfig triple_workload(const Options &o) {
  ProgramConfig p;
  p.seed          = o.seed;
  p.ops           = o.cycles ? uint32_t(o.cycles) : 12000;
  p.ready_drop_pm = uint32_t(o.core_backpressure * 1000 + 0.5);
  return p;
}

SubordinateConfig triple_system(const Options &o) {
  SubordinateConfig s;
  s.seed         = o.seed;
  s.ready_chance = 1.0 - o.backpressure;
  s.valid_chance = 1.0 - o.backpressure / 2;
  return s;
}

Expected ideal_run(const ProgramConfig &program, Failures &failures) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  DirectRig rig(r);
  std::string error = rig.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  return rig.expected();
}

uint32_t read_register(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

int output_bit(const std::string &name) {
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == name) return bit;
  }
  return -1;
}

// ----------------------------------------------------------------------------
// Start-up of three cores and the watch of every cycle
// ----------------------------------------------------------------------------
// The fence is counted once armed. The first cycle in which a core's TCM
// request or inputs differ from core 0's is kept, to report where the cores
// parted in a run that should not part them.
struct Watch {
  bool        armed  = false;
  uint64_t    closed = 0;
  uint64_t    first  = 0;
  uint64_t    parted = 0;
  std::string parted_what;
};

void watch_cycles(Harness &h, Watch &watch) {
  h.set_observer([&h, &watch] {
    if (watch.armed && !h.fence_open()) {
      if (!watch.closed) watch.first = h.now();
      watch.closed++;
    }
    if (watch.parted || h.core_count() != 3) return;
    const CoreOut &lead = h.core_driven(0);
    const CoreIn  &feed = h.core_in(0);
    for (int c = 1; c < 3; ++c) {
      const CoreOut &o  = h.core_driven(c);
      const CoreIn  &in = h.core_in(c);
      char text[160];
      if (o.tcm_req != lead.tcm_req || (o.tcm_req && o.tcm_addr != lead.tcm_addr)) {
        std::snprintf(text, sizeof text, "core %d TCM request %d at 0x%x, core 0 %d at 0x%x", c, o.tcm_req,
                      o.tcm_addr, lead.tcm_req, lead.tcm_addr);
      } else if (in.tcm_ready != feed.tcm_ready || (in.tcm_ready && in.tcm_rdata != feed.tcm_rdata)) {
        std::snprintf(text, sizeof text, "core %d TCM ready %d data 0x%llx, core 0 ready %d data 0x%llx", c,
                      in.tcm_ready, (unsigned long long)in.tcm_rdata, feed.tcm_ready,
                      (unsigned long long)feed.tcm_rdata);
      } else if (in.rst_n != feed.rst_n || in.halt_req != feed.halt_req) {
        std::snprintf(text, sizeof text, "core %d reset %d halt %d, core 0 reset %d halt %d", c, in.rst_n,
                      in.halt_req, feed.rst_n, feed.halt_req);
      } else {
        continue;
      }
      watch.parted      = h.now();
      watch.parted_what = text;
      return;
    }
  });
}

bool start_triple(Harness &h) {
  if (h.core_count() != 3) {
    h.fail("the harness was built with " + std::to_string(h.core_count()) + " cores, the test needs 3");
    return false;
  }
  power_up(h);
  return h.run_until(
      [&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0 && h.core(2).pc() > 0; }, 4000,
      "start-up of three cores with the fence open");
}

// A fault-free stretch must keep the three cores together.
void check_together(Harness &h, const Watch &watch, uint64_t until) {
  if (watch.parted && watch.parted < until)
    h.fail("cores parted at cycle " + std::to_string(watch.parted) + ": " + watch.parted_what);
}

// ----------------------------------------------------------------------------
// Fault-free runs
// ----------------------------------------------------------------------------
void test_tmr3_smoke(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.backpressure  = o.backpressure > 0;
  Expected expected     = ideal_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  Watch watch;
  watch_cycles(h, watch);
  if (start_triple(h)) {
    h.finish(expected, true);
    check_together(h, watch, ~0ull);
    if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of a clean run");
    if (read_register(h, reg::RESYNC_COUNT) != 0) h.fail("RESYNC_COUNT not zero after a fault-free run");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Transient in one core
// ----------------------------------------------------------------------------
// The group is given by --filter (axi, tcm, save or state) and the core by
// --source.
void test_tmr3_transient(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.bstore_pm     = 20;
  Expected expected     = ideal_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int core = o.source < 0 ? 0 : o.source % 3;
  Watch watch;
  watch_cycles(h, watch);

  if (start_triple(h)) {
    h.run(3000 + o.seed * 97 % 1000);
    h.run_until([&] { return !h.in_selftest(); }, 2000, "the end of a self-test window");
    uint64_t at = h.now() + 1;
    check_together(h, watch, at);

    // Injection
    if (o.filter == "state") {
      h.flip_state(core, int(o.seed % STATE_WORDS), int(o.seed * 7 % 64));
    } else {
      // A field that the core drives in the cycle of the flip
      const char *field = o.filter == "tcm" ? "tcm.wdata[0]" : o.filter == "save" ? "save.data[17]" : "axi.ar[20]";
      int bit           = output_bit(field);
      if (bit < 0) h.fail(std::string("no output field ") + field);
      else h.flip_output(core, bit, at);
    }
    watch.armed = true;

    // One forward recovery
    uint64_t done = 0;
    h.run_until(
        [&] {
          if (h.now() % 16) return false;
          if (read_register(h, reg::RESYNC_COUNT) == 0) return false;
          done = h.now();
          return true;
        },
        1500 + 4000, "one forward recovery");
    if (done) std::printf("forward recovery: %llu cycles\n", (unsigned long long)(done - at));
    if (done && done - at > 1500 + 400) h.fail("forward recovery took more than 1,500 cycles plus the wait");

    h.finish(expected, false);
    if (watch.closed) h.fail("fence closed for " + std::to_string(watch.closed) + " cycles from cycle " +
                             std::to_string(watch.first) + " after a one-core transient");
    if (h.failstop()) h.fail("fail-stop after a one-core transient");
    if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling after a forward recovery");
    uint32_t count = read_register(h, reg::RESYNC_COUNT);
    if (count != 1) h.fail("RESYNC_COUNT " + std::to_string(count) + ", expected 1");
    uint64_t status = h.fault_status();
    if (!(status >> (SRC_MINOR0 + core) & 1)) h.fail("MINOR bit of core " + std::to_string(core) + " not set");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Two cores in one cycle
// ----------------------------------------------------------------------------
void test_tmr3_double(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  Expected expected     = ideal_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int first = o.source < 0 ? 0 : o.source % 3;
  int other = (first + 1) % 3;
  Watch watch;
  watch_cycles(h, watch);

  if (start_triple(h)) {
    h.run(3000 + o.seed * 89 % 1000);
    h.run_until([&] { return !h.in_selftest(); }, 2000, "the end of a self-test window");
    uint64_t at = h.now() + 1;
    check_together(h, watch, at);

    // Different bits of the read address
    size_t measured = h.fence().injections.size();
    h.flip_output(first, output_bit("axi.ar[20]"), at);
    h.flip_output(other, output_bit("axi.ar[21]"), at);
    watch.armed = true;

    // Fence latency at the admission gate, as the 2-core fence campaign
    // counts it
    h.run(70);
    int64_t admit = -1, open = -1;
    for (size_t k = measured; k < h.fence().injections.size(); ++k) {
      const Injection &injection = h.fence().injections[k];
      if (injection.admit_latency >= 0 && (admit < 0 || injection.admit_latency < admit))
        admit = injection.admit_latency;
      if (injection.open_latency >= 0 && (open < 0 || injection.open_latency < open)) open = injection.open_latency;
    }
    std::printf("fence after the flips: admit %lld, open %lld cycles\n", (long long)admit, (long long)open);
    if (admit < 0) h.fail("admission still open 64 cycles after a flip in two cores");
    else if (admit > 3) h.fail("admission closed " + std::to_string(admit) + " cycles after the flips");

    h.finish(expected, false);
    if (h.failstop()) h.fail("fail-stop after one no-majority fault");
    if (read_register(h, reg::RESYNC_COUNT) != 0) h.fail("a forward recovery after a no-majority fault");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Forced majority instances
// ----------------------------------------------------------------------------
// Instance by --source: TCM first (0), TCM second (1), system first (2),
// system second (3), comparator copy 0 (4) and copy 1 (5). A forced bit must
// raise a fault and no corrupted write may leave.
void test_tmr3_vote_force(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.bstore_pm     = 20;
  Expected expected     = ideal_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int point = o.source < 0 ? 0 : o.source;
  Watch watch;
  watch_cycles(h, watch);

  if (start_triple(h)) {
    h.run(2000);
    check_together(h, watch, h.now());
    if (!tb_vote_force) {
      h.fail("the testbench has no tb_vote_force, the majority instances cannot be forced");
    } else {
      svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
      if (scope) svSetScope(scope);
      // Assertions are off while the bit is held, because the block's own
      // check of the voted request fires on exactly this force.
      h.assertions(false);
      if (!scope || !tb_vote_force(point, int(o.seed % 8), 1)) {
        h.fail("majority instance " + std::to_string(point) + " refused the force");
      } else {
        h.run(400);
        svSetScope(scope);
        tb_vote_force(point, int(o.seed % 8), 0);
        h.run(16);
        h.assertions(true);
        h.run(2000);
        uint64_t status = h.fault_status();
        if (!status) h.fail("no fault source raised by a forced bit on majority instance " + std::to_string(point));
        h.check_no_corruption();
      }
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Stall at the default timer
// ----------------------------------------------------------------------------
void test_tmr3_stall(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 100000;
  program.readback      = false;
  program.init_tcm      = false;
  Harness h(o, program, triple_system(o), argc, argv);

  if (start_triple(h)) {
    uint64_t start  = h.now();
    uint64_t stall0 = read_register(h, reg::STALL_CYCLES);
    uint64_t seen0  = h.observed_stall();
    h.run_until([&] { return h.core(0).finished(); }, 40ull * program.ops, "the end of the workload");
    uint64_t cycles  = h.now() - start;
    uint64_t stall   = read_register(h, reg::STALL_CYCLES) - stall0;
    uint64_t seen    = h.observed_stall() - seen0;
    double   percent = 100.0 * double(stall) / double(cycles);
    double   seen_percent = 100.0 * double(seen) / double(cycles);
    std::printf("stall workload: %llu cycles\n", (unsigned long long)cycles);
    std::printf("  STALL_CYCLES          %llu (%.2f%%)\n", (unsigned long long)stall, percent);
    std::printf("  stall seen at core 0  %llu (%.2f%%), target 3%%\n", (unsigned long long)seen, seen_percent);
    if (percent > 3.0 || seen_percent > 3.0) h.fail("stall above 3% of cycles");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
void test_tmr3_regs(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = 3000;
  Harness h(o, program, triple_system(o), argc, argv);

  if (start_triple(h)) {
    uint32_t config = read_register(h, reg::CONFIG);
    if ((config & 3) != 3) h.fail("CONFIG gives " + std::to_string(config & 3) + " cores, expected 3");
    if (read_register(h, reg::SKEW) != 0) h.fail("SKEW not 0 in the 3-core build");
    h.apb_write(reg::SKEW, 2, 0xf, false);
    if (read_register(h, reg::SKEW) != 0) h.fail("SKEW took a write in the 3-core build");
    uint32_t status = read_register(h, reg::CORE_STATUS);
    if (status != 0) h.fail("CORE_STATUS " + std::to_string(status) + " after a fault-free start");
    if (read_register(h, reg::RESYNC_COUNT) != 0) h.fail("RESYNC_COUNT not zero after start-up");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

struct TripleRegistrar {
  TripleRegistrar() {
    auto &r              = test_registry();
    r["tmr3_smoke"]      = test_tmr3_smoke;
    r["tmr3_transient"]  = test_tmr3_transient;
    r["tmr3_double"]     = test_tmr3_double;
    r["tmr3_vote_force"] = test_tmr3_vote_force;
    r["tmr3_regs"]       = test_tmr3_regs;
    r["tmr3_stall"]      = test_tmr3_stall;
  }
} triple_registrar;

}  // namespace
