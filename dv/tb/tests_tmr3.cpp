// ============================================================================
// tests_tmr3.cpp  Top tests of the triple-core build
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "harness.h"
#include "svdpi.h"
#include "test_common.h"
#include "tmr_model.h"

extern "C" int tb_vote_force(int point, int position, int enable) __attribute__((weak));
extern "C" int tb_cmp_stuck(int copy, int core, int enable) __attribute__((weak));
extern "C" int tb_chan_force(int point, int enable) __attribute__((weak));

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// Sequencer states as STATUS.SEQ_STATE gives them
enum SeqState {
  SEQ_RESET   = 0,
  SEQ_FLUSH   = 1,
  SEQ_HALT    = 2,
  SEQ_RESTORE = 3,
  SEQ_QUIESCE = 4,
  SEQ_TEST    = 5,
  SEQ_REOPEN  = 6,
  SEQ_CAPTURE = 7,
  SEQ_COMMIT  = 8,
  SEQ_RESUME  = 9,
  SEQ_RUN     = 10,
};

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
// Once armed, the watch counts the cycles with the fence closed inside and
// outside the self-test window, the cycles with the fail-safe pins stopped,
// the first cycle in which the driven outputs of the cores differ, and the
// points of a forward recovery. Before that it keeps the first cycle in which
// a core's TCM request or inputs differ from core 0's.
struct Watch {
  bool        armed        = false;
  uint64_t    closed       = 0;
  uint64_t    closed_test  = 0;
  uint64_t    first        = 0;
  int         first_state  = -1;
  uint64_t    pins_stopped = 0;
  uint64_t    parted       = 0;
  std::string parted_what;

  uint64_t diverged   = 0;
  uint64_t masked     = 0;
  uint8_t  mask       = 0;
  uint64_t unmasked   = 0;
  uint64_t resumed    = 0;
  uint64_t halt_asked = 0;
  uint64_t halted     = 0;
  uint64_t discarded  = 0;
  uint64_t commits_at_discard = 0;
  uint64_t commits_at_resume  = 0;

  // Times each core has left reset
  std::array<uint32_t, 3> releases = {0, 0, 0};
  std::array<bool, 3>     in_reset = {true, true, true};

  // Runs of closed cycles with the sequencer state and the self-test window
  struct Span {
    uint64_t start, end;
    int      state;
    bool     test;
  };
  std::vector<Span> spans;
};

int lead_core(Harness &h) {
  for (int c = 0; c < 3; ++c)
    if (!(h.core_hold() >> c & 1)) return c;
  return 0;
}

void watch_forward(Harness &h, Watch &watch) {
  uint64_t now = h.now();
  int lead     = lead_core(h);
  uint8_t held = h.core_hold();

  if (!h.fence_open()) {
    int state = h.seq_state();
    if (watch.spans.empty() || watch.spans.back().end != now - 1 || watch.spans.back().state != state ||
        watch.spans.back().test != h.in_selftest())
      watch.spans.push_back({now, now, state, h.in_selftest()});
    else
      watch.spans.back().end = now;
    // The self-test closes both fence copies to test them, and the REOPEN
    // state that follows opens them again.
    if (h.in_selftest() || state == SEQ_REOPEN) {
      watch.closed_test++;
    } else {
      if (!watch.closed) {
        watch.first       = now;
        watch.first_state = h.seq_state();
      }
      watch.closed++;
    }
  }
  if (!h.pins_toggling(1)) watch.pins_stopped++;
  if (!watch.discarded && h.probe().discard) {
    watch.discarded          = now;
    watch.commits_at_discard = h.commits();
  }

  if (!watch.diverged)
    for (int c = 0; c < 3; ++c)
      for (int d = c + 1; d < 3; ++d)
        if (!(held >> c & 1) && !(held >> d & 1) && h.core_in(c).rst_n &&
            !same_outputs(h.core_driven(c), h.core_driven(d)))
          watch.diverged = now - 1;

  uint8_t mask = h.core_mask();
  if (mask && !watch.masked) {
    watch.masked = now;
    watch.mask   = mask;
  }
  if (watch.masked && !watch.halt_asked && h.core_in(lead).halt_req) watch.halt_asked = now;
  if (watch.halt_asked && !watch.halted) {
    bool all = true;
    for (int c = 0; c < 3; ++c)
      if (!((watch.mask | held) >> c & 1) && !h.core_driven(c).halted) all = false;
    if (all) watch.halted = now;
  }
  if (watch.masked && !mask && !watch.unmasked) watch.unmasked = now;
  if (watch.unmasked && !watch.resumed && h.core_in(lead).resume) {
    watch.resumed           = now - 1;
    watch.commits_at_resume = h.commits();
  }
}

void watch_cycles(Harness &h, Watch &watch) {
  h.set_observer([&h, &watch] {
    for (int c = 0; c < h.core_count() && c < 3; ++c) {
      bool reset = !h.core_in(c).rst_n;
      if (watch.in_reset[size_t(c)] && !reset) watch.releases[size_t(c)]++;
      watch.in_reset[size_t(c)] = reset;
    }
    if (watch.armed) watch_forward(h, watch);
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

// A minority must leave the fence open and the pins toggling, outside the
// single-cycle fence terms of the self-test, and must not roll back.
void check_open_throughout(Harness &h, const Watch &watch, const std::string &what) {
  std::printf("fence closed for %llu cycles in the self-test window and REOPEN, %llu cycles elsewhere\n",
              (unsigned long long)watch.closed_test, (unsigned long long)watch.closed);
  if (watch.closed || h.options.verbose)
    for (const auto &span : watch.spans)
      std::printf("  closed %llu to %llu, state %d%s\n", (unsigned long long)span.start,
                  (unsigned long long)span.end, span.state, span.test ? ", self-test" : "");
  if (watch.closed)
    h.fail("fence closed outside the self-test window for " + std::to_string(watch.closed) + " cycles from cycle " +
           std::to_string(watch.first) + " (sequencer state " + std::to_string(watch.first_state) + ") after " +
           what);
  if (watch.pins_stopped) h.fail("fail-safe pins stopped in " + std::to_string(watch.pins_stopped) +
                                 " cycles after " + what);
  if (watch.discarded) h.fail("rollback at cycle " + std::to_string(watch.discarded) + " after " + what);
}

// The end of a forward recovery is the cycle in which the resume reaches the
// cores. The wait for transfers accepted before the halt is what the halt
// took beyond its own 17 cycles.
void check_forward_bound(Harness &h, const Watch &watch) {
  if (!watch.diverged || !watch.resumed) {
    h.fail("forward recovery not seen: first difference " + std::to_string(watch.diverged) + ", mask set " +
           std::to_string(watch.masked) + ", cleared " + std::to_string(watch.unmasked) + ", resume " +
           std::to_string(watch.resumed));
    return;
  }
  uint64_t halt_wait = watch.halted > watch.halt_asked ? watch.halted - watch.halt_asked : 0;
  uint64_t wait      = halt_wait > 17 ? halt_wait - 17 : 0;
  uint64_t length    = watch.resumed - watch.diverged;
  std::printf("forward recovery: %llu cycles from the first mismatching output to the resume, halt %llu cycles, "
              "mask set after %llu\n",
              (unsigned long long)length, (unsigned long long)halt_wait,
              (unsigned long long)(watch.masked - watch.diverged));
  if (length > 1500 + wait)
    h.fail("forward recovery ended " + std::to_string(length) + " cycles after the first mismatching output, "
           "bound " + std::to_string(1500 + wait));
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
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  Watch watch;
  watch_cycles(h, watch);
  if (start_triple(h)) {
    h.finish(expected, true);
    check_together(h, watch, ~0ull);
    if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of a clean run");
    if (read_register(h, reg::RESYNC_COUNT) != 0) h.fail("RESYNC_COUNT not zero after a fault-free run");
    // Only a minority starts a forward recovery, so each core leaves reset
    // once, at start-up
    for (int c = 0; c < 3; ++c)
      if (watch.releases[size_t(c)] != 1)
        h.fail("core " + std::to_string(c) + " left reset " + std::to_string(watch.releases[size_t(c)]) +
               " times in a fault-free run");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Transient in one core
// ----------------------------------------------------------------------------
// Expected counts after one forward recovery of a core and the commits that
// followed it
uint32_t expected_core_status(int core, uint64_t later_commits, uint32_t &resyncs) {
  TmrModel model(3);
  model.reset_released();
  model.resume();
  VerdictResult minority;
  minority.verdict = Verdict::MINORITY;
  minority.core    = core;
  model.step(minority);
  model.commit();
  model.resume();
  for (uint64_t k = 0; k < later_commits; ++k) model.commit();
  resyncs = model.resyncs();
  return model.core_status();
}

void check_after_forward(Harness &h, int core, uint64_t commits_after) {
  uint32_t resyncs = 0;
  uint32_t want    = expected_core_status(core, h.commits() - commits_after, resyncs);
  uint32_t count   = read_register(h, reg::RESYNC_COUNT);
  if (count != resyncs) h.fail("RESYNC_COUNT " + std::to_string(count) + ", expected " + std::to_string(resyncs));
  uint32_t status = read_register(h, reg::CORE_STATUS);
  if (status != want) {
    char text[96];
    std::snprintf(text, sizeof text, "CORE_STATUS 0x%05x, expected 0x%05x", status, want);
    h.fail(text);
  }
  if (read_register(h, reg::RECOVERY_COUNT) != 0) h.fail("RECOVERY_COUNT not 0 after a forward recovery");
  uint64_t faults = h.fault_status();
  if (!(faults >> (SRC_MINOR0 + core) & 1)) h.fail("MINOR bit of core " + std::to_string(core) + " not set");
  if (faults & (1ull << SRC_CMP0 | 1ull << SRC_CMP1)) h.fail("CMP0 or CMP1 raised by a one-core fault");
}

// The group is given by --filter (axi, tcm, save or state) and the core by
// --source.
void test_tmr3_transient(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.bstore_pm     = 20;
  Expected expected     = reference_run(program, failures);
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

    // A state word shows at the latest in the save stream of the closing
    // commit, so the end of the program is awaited first.
    h.finish(expected, false);
    h.run_until([&] { return !watch.masked || watch.resumed; }, 3000, "the resume of the forward recovery");
    check_forward_bound(h, watch);
    check_open_throughout(h, watch, "a one-core transient");
    if (h.failstop()) h.fail("fail-stop after a one-core transient");
    if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling after a forward recovery");
    if (watch.masked && watch.mask != 1u << core)
      h.fail("mask " + std::to_string(watch.mask) + " set, expected core " + std::to_string(core));
    check_after_forward(h, core, watch.commits_at_resume);
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Two cores in one cycle
// ----------------------------------------------------------------------------
void test_tmr3_double(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  Expected expected     = reference_run(program, failures);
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
// raise a fault and no corrupted write may leave. The bit is seed % 8 of the
// instance's vector, or for the system instances a field given by --filter
// (aw_addr for write address bit 5, w_data for write data bit 3).
void test_tmr3_vote_force(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 6000;
  program.bstore_pm     = 20;
  Expected expected     = reference_run(program, failures);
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
      // The compared vector holds the block's handshake bits below the core
      // outputs.
      constexpr int GIVEN_BITS = 8;
      int position             = int(o.seed % 8);
      const char *field        = o.filter == "aw_addr" ? "axi.aw[30]" : o.filter == "w_data" ? "axi.w.data[3]" : "";
      if (*field && (point == 2 || point == 3)) position = GIVEN_BITS + output_bit(field);
      // An address or data bit acts only on a transfer that carries it, so
      // the force starts with a write address or beat from the cores.
      if (*field && (point == 2 || point == 3)) {
        bool beat = o.filter == "w_data";
        h.run_until([&] { return beat ? h.core_driven(0).w_valid : h.core_driven(0).aw_valid; }, 20000,
                    beat ? "a write beat" : "a write address");
        svSetScope(scope);
      }
      std::printf("majority instance %d, bit %d%s%s from cycle %llu\n", point, position, *field ? " " : "", field,
                  (unsigned long long)h.now());
      if (!scope || !tb_vote_force(point, position, 1)) {
        h.fail("majority instance " + std::to_string(point) + " refused the force");
      } else {
        h.run(400);
        svSetScope(scope);
        tb_vote_force(point, position, 0);
        h.run(16);
        h.assertions(true);
        h.run(2000);
        // The program runs to its end, so that every write made under the
        // force is released and checked. A corrected beat shows only when it
        // is released.
        if (!h.failstop()) h.finish(expected, false);
        uint64_t status = h.fault_status();
        std::printf("fault status 0x%016llx, fail-stop %d\n", (unsigned long long)status, h.failstop());
        if (!status) h.fail("no fault source raised by a forced bit on majority instance " + std::to_string(point));
        h.check_no_corruption();
      }
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Helpers of the fault runs
// ----------------------------------------------------------------------------
uint32_t fault_count(Harness &h) { return read_register(h, reg::STATUS) >> 8 & 7; }

bool sequencer_running(Harness &h) { return h.seq_state() == SEQ_RUN && h.fence_open(); }

void wait_outside_window(Harness &h) {
  h.run_until([&] { return !h.in_selftest() && sequencer_running(h); }, 4000, "running cores outside a self-test");
}

VerdictResult minority_of(int core) {
  VerdictResult v;
  v.verdict = Verdict::MINORITY;
  v.core    = core;
  return v;
}

VerdictResult no_majority() {
  VerdictResult v;
  v.verdict = Verdict::NO_MAJORITY;
  return v;
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%05x", value);
  return text;
}

// Sequencer states of a forward recovery, entered in this order
const int FORWARD_PATH[] = {SEQ_RUN,  SEQ_HALT, SEQ_QUIESCE, SEQ_TEST,    SEQ_REOPEN, SEQ_CAPTURE, SEQ_COMMIT, SEQ_RESET,
                            SEQ_HALT, SEQ_RESTORE, SEQ_QUIESCE, SEQ_TEST, SEQ_REOPEN, SEQ_RESUME, SEQ_RUN};
constexpr int FORWARD_STATES = int(sizeof FORWARD_PATH / sizeof FORWARD_PATH[0]);

// Runs until the sequencer enters the state at index target of the forward
// path, or reports where it left the path.
bool wait_forward_state(Harness &h, int target) {
  int position = 0, last = h.seq_state(), left = -1;
  bool reached = h.run_until(
      [&] {
        int state = h.seq_state();
        if (state != last) {
          if (position + 1 < FORWARD_STATES && state == FORWARD_PATH[position + 1]) position++;
          else if (left < 0) left = state;
          last = state;
        }
        return position >= target || left >= 0;
      },
      4000, "state " + std::to_string(FORWARD_PATH[target]) + " of the forward recovery");
  if (left >= 0) {
    h.fail("the sequencer left the forward-recovery path for state " + std::to_string(left) + " after state " +
           std::to_string(FORWARD_PATH[position]));
    return false;
  }
  return reached;
}

// ----------------------------------------------------------------------------
// Second transient during a forward recovery
// ----------------------------------------------------------------------------
// Core --source takes the first flip and the next core the second, in the
// step of section 11.4 given by --filter (1 to 11). Step 4 flips a state word,
// because outputs are not compared in the self-test window, and it shows in
// the capture.
void test_tmr3_forward_step(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 6000;
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int first  = o.source < 0 ? 0 : o.source % 3;
  int second = (first + 1) % 3;
  int step   = o.filter.empty() ? 1 : std::atoi(o.filter.c_str());
  Watch watch;
  watch_cycles(h, watch);

  // Expected outcome
  TmrModel model(3);
  model.reset_released();
  model.resume();
  TmrOutcome forward = model.step(minority_of(first));
  if (step >= 7) model.commit();
  TmrOutcome back = model.step(no_majority());
  model.reset_released();
  model.resume();
  if (forward.action != TmrAction::FORWARD || back.action != TmrAction::ROLLBACK)
    h.fail(std::string("model gives ") + action_name(forward.action) + " and " + action_name(back.action));

  if (step < 1 || step > 11) h.fail("step " + o.filter + " is not a step of the forward recovery");
  else if (start_triple(h)) {
    h.run(2000 + o.seed * 53 % 1000);
    wait_outside_window(h);
    uint64_t at = h.now() + 1;
    check_together(h, watch, at);
    uint64_t commits = h.commits();
    h.flip_output(first, output_bit("axi.ar[20]"), at);
    watch.armed = true;

    // Step 1 is the verdict, taken by a flip in the next cycle. Steps 2 to 11
    // start at these states of the path.
    static const int STATE_OF_STEP[12] = {0, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10};
    bool placed = true;
    if (step == 1) {
      h.flip_output(second, output_bit("axi.ar[21]"), at + 1);
    } else if (wait_forward_state(h, STATE_OF_STEP[step])) {
      int state = h.seq_state();
      if (step == 4) h.flip_state(second, CoreModel::SCRATCH + 7, 5);
      else h.flip_output(second, output_bit("axi.ar[21]"), h.now());
      std::printf("second flip in core %d at cycle %llu, sequencer state %d\n", second, (unsigned long long)h.now(),
                  state);
    } else {
      placed = false;
    }

    if (placed) {
      h.run_until([&] { return watch.discarded || h.failstop(); }, 4000, "the rollback");
      h.run_until([&] { return sequencer_running(h) || h.failstop(); }, 4000, "the end of the rollback");
      uint64_t between = watch.commits_at_discard - commits;
      std::printf("rollback at cycle %llu after %llu commits, %s checkpoint expected\n",
                  (unsigned long long)watch.discarded, (unsigned long long)between,
                  back.to_older ? "the older" : "the new");
      if (back.to_older && between != 0) h.fail("the rollback followed the commit of the forward recovery");
      if (!back.to_older && between != 1) h.fail("the rollback did not follow the commit of the forward recovery");
      if (h.failstop()) h.fail("fail-stop after a second transient in a forward recovery");

      uint32_t recoveries = read_register(h, reg::RECOVERY_COUNT);
      uint32_t resyncs    = read_register(h, reg::RESYNC_COUNT);
      uint32_t status     = read_register(h, reg::CORE_STATUS);
      uint32_t count      = fault_count(h);
      if (recoveries != model.recoveries())
        h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected " + std::to_string(model.recoveries()));
      if (resyncs != model.resyncs())
        h.fail("RESYNC_COUNT " + std::to_string(resyncs) + ", expected " + std::to_string(model.resyncs()));
      if (status != model.core_status())
        h.fail("CORE_STATUS " + hex32(status) + ", expected " + hex32(model.core_status()));
      if (count != model.fault_count())
        h.fail("fault count " + std::to_string(count) + ", expected " + std::to_string(model.fault_count()));
      h.finish(expected, false);
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Permanent fault in one core
// ----------------------------------------------------------------------------
// TCM write data bit 0 of core --source is stuck at 1. Its minorities start
// forward recoveries until the count limit retires the core. Flips in the
// remaining pair then roll back until the fault count ends in fail-stop.
void test_tmr3_permanent(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 20000;
  Harness h(o, program, triple_system(o), argc, argv);
  int faulty = o.source < 0 ? 0 : o.source % 3;
  int pair   = (faulty + 1) % 3;
  Watch watch;
  watch_cycles(h, watch);
  TmrModel model(3);
  model.reset_released();
  model.resume();

  if (start_triple(h)) {
    h.run(1000);
    check_together(h, watch, h.now());
    uint64_t stuck_from = h.now();
    h.set_tcm_driver([&h, faulty, stuck_from](int core, CoreOut &out) {
      if (core == faulty && h.now() >= stuck_from && out.tcm_req && out.tcm_we) out.tcm_wdata |= 1;
    });

    // Minorities up to the limit
    std::vector<TmrAction> actions;
    while (actions.empty() || actions.back() == TmrAction::FORWARD) {
      TmrOutcome outcome = model.step(minority_of(faulty));
      actions.push_back(outcome.action);
      if (outcome.action == TmrAction::FORWARD) {
        model.commit();
        model.resume();
      }
    }
    uint32_t want_status = model.core_status();
    bool retired         = h.run_until(
        [&] { return h.now() % 64 == 0 && (read_register(h, reg::CORE_STATUS) >> reg::CORE_STATUS_RETIRED_SHIFT & 7); },
        40000, "the retirement of the faulty core");
    uint64_t retired_at = h.now();
    uint32_t status     = read_register(h, reg::CORE_STATUS);
    uint32_t resyncs    = read_register(h, reg::RESYNC_COUNT);
    std::printf("retired at cycle %llu: CORE_STATUS %s, RESYNC_COUNT %u, model %s after %zu minorities\n",
                (unsigned long long)retired_at, hex32(status).c_str(), resyncs, hex32(want_status).c_str(),
                actions.size());
    if (retired) {
      if (status != want_status) h.fail("CORE_STATUS " + hex32(status) + ", expected " + hex32(want_status));
      if (resyncs != model.resyncs())
        h.fail("RESYNC_COUNT " + std::to_string(resyncs) + ", expected " + std::to_string(model.resyncs()));
      uint64_t faults = h.fault_status();
      if (!(faults >> (SRC_RETIRE0 + faulty) & 1)) h.fail("RETIRE bit of the faulty core not set");
      if (!h.irq()) h.fail("no interrupt for the retirement");
      if (h.core_in(faulty).rst_n) h.fail("the retired core is out of reset");
      if (h.core_hold() != 1u << faulty) h.fail("held cores " + std::to_string(h.core_hold()));

      // The pair runs on, and each flip in it rolls back. The retired core,
      // held in reset, must be given no B, R or restore valid.
      uint64_t given = 0, first_given = 0;
      h.set_observer([&] {
        const CoreIn &in = h.core_in(faulty);
        if (!in.rst_n && (in.b_valid || in.r_valid || in.rest_valid)) {
          if (!given) first_given = h.now();
          given++;
        }
      });
      h.run(1000);
      if (h.core_in(faulty).rst_n) h.fail("the retired core left reset while the pair ran on");
      for (int k = 0; k < 8 && !h.failed() && !h.failstop(); ++k) {
        wait_outside_window(h);
        TmrOutcome want = model.step(no_majority());
        uint64_t before = h.discards();
        h.flip_output(pair, output_bit("axi.ar[20]"), h.now() + 1);
        h.run_until([&] { return h.discards() > before || h.failstop(); }, 200, "the reaction to a flip in the pair");
        std::printf("flip %d in the pair: %s, model %s\n", k + 1, h.failstop() ? "fail-stop" : "rollback",
                    action_name(want.action));
        if (want.action == TmrAction::FAILSTOP) {
          if (!h.failstop()) h.run_until([&] { return h.failstop(); }, 200, "fail-stop at the fault-count limit");
          break;
        }
        if (h.failstop()) {
          h.fail("fail-stop where the model gives " + std::string(action_name(want.action)));
          break;
        }
        model.reset_released();
        model.resume();
        h.run_until([&] { return sequencer_running(h); }, 4000, "the end of the rollback");
        if (h.core_in(faulty).rst_n) h.fail("the retired core left reset in a rollback");
        uint32_t recoveries = read_register(h, reg::RECOVERY_COUNT);
        if (recoveries != model.recoveries())
          h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected " +
                 std::to_string(model.recoveries()));
        h.run(500);
      }
      if (!h.failstop()) h.fail("no fail-stop at the fault-count limit of the pair");
      if (given)
        h.fail("the retired core was given a B, R or restore valid in " + std::to_string(given) +
               " cycles from cycle " + std::to_string(first_given));
    }
    h.check_no_corruption();
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Comparator copy stuck at equal
// ----------------------------------------------------------------------------
// --source 3k + N holds the vector register of core N in copy k equal to
// that of the next core. The next self-test must fail. With --filter
// minority a flip in core N comes first, which the copies name differently.
void test_tmr3_cmp_stuck(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 8000;
  Harness h(o, program, triple_system(o), argc, argv);
  int copy = o.source < 0 ? 0 : o.source / 3 % 2;
  int core = o.source < 0 ? 0 : o.source % 3;
  Watch watch;
  watch_cycles(h, watch);

  if (start_triple(h)) {
    h.run(1500);
    wait_outside_window(h);
    svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
    if (!tb_cmp_stuck || !scope) {
      h.fail("the testbench has no tb_cmp_stuck, the comparator registers cannot be held");
    } else {
      svSetScope(scope);
      h.assertions(false);
      if (!tb_cmp_stuck(copy, core, 1)) h.fail("comparator copy " + std::to_string(copy) + " refused the force");
      uint64_t held = h.now();

      if (o.filter == "minority") {
        h.flip_output(core, output_bit("axi.ar[20]"), h.now() + 1);
        watch.armed = true;
        h.run(8);
        if (h.fence().injections.empty() || h.fence().injections.back().admit_latency < 0)
          h.fail("admission still open after a minority that the copies name differently");
        else if (h.fence().injections.back().admit_latency > 3)
          h.fail("admission closed " + std::to_string(h.fence().injections.back().admit_latency) +
                 " cycles after the flip");
      }

      uint64_t faults = 0;
      h.run_until(
          [&] {
            if (h.now() % 32) return false;
            faults = h.fault_status();
            return (faults >> SRC_SELFTEST & 1) != 0;
          },
          12000, "SELFTEST after a comparator copy was held at equal");
      std::printf("copy %d core %d held at cycle %llu, SELFTEST seen by cycle %llu, status 0x%016llx\n", copy, core,
                  (unsigned long long)held, (unsigned long long)h.now(), (unsigned long long)faults);
      if (o.filter == "minority") {
        if (!(faults & (1ull << SRC_CMP0 | 1ull << SRC_CMP1))) h.fail("neither CMP0 nor CMP1 raised");
        if (read_register(h, reg::RESYNC_COUNT) != 0) h.fail("forward recovery where the copies disagree");
      } else if (faults & (1ull << SRC_CMP0 | 1ull << SRC_CMP1 | 7ull << SRC_MINOR0)) {
        h.fail("comparator or minority sources raised before the self-test found the fault");
      }
    }
    h.check_no_corruption();
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Uncorrectable word in one core's TCM decoder
// ----------------------------------------------------------------------------
// Core --source takes a TCM read with two data bits inverted and the error
// flag set, as its own decoder would give it. A read into a register that the
// program never uses again changes nothing, so further reads are taken that
// way, 200 cycles apart, until the core's outputs differ.
void test_tmr3_tcm_decoder(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 8000;
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int core = o.source < 0 ? 1 : o.source % 3;
  Watch watch;
  watch_cycles(h, watch);

  if (start_triple(h)) {
    // The load that takes the word is not run again by the forward recovery,
    // so the faulted core's own load record keeps it.
    h.set_reference_core((core + 1) % 3);
    h.run(2000 + o.seed * 31 % 1000);
    wait_outside_window(h);
    check_together(h, watch, h.now());
    watch.armed = true;
    bool     read_before = false;
    uint64_t next_at     = h.now();
    int      taken       = 0;
    h.set_input_hook([&](int c, CoreIn &in) {
      if (c != core) return;
      if (read_before && !watch.diverged && h.now() >= next_at && taken < 8) {
        in.tcm_rdata ^= 0x11;
        in.tcm_err = true;
        taken++;
        next_at = h.now() + 200;
      }
      const CoreOut &out = h.core_driven(c);
      read_before        = out.tcm_req && !out.tcm_we && in.tcm_ready;
    });
    h.run_until([&] { return watch.diverged != 0; }, 4000, "a difference after the uncorrectable reads");
    std::printf("%d uncorrectable reads in core %d, outputs differ from cycle %llu\n", taken, core,
                (unsigned long long)watch.diverged);
    h.finish(expected, false);
    h.run_until([&] { return !watch.masked || watch.resumed; }, 3000, "the resume of the forward recovery");
    check_forward_bound(h, watch);
    check_open_throughout(h, watch, "an uncorrectable word in one core's decoder");
    check_after_forward(h, core, watch.commits_at_resume);
    if (h.fault_status() >> SRC_TCM_RD & 1) h.fail("TCM_RD raised by one core's decoder");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Corner cases
// ----------------------------------------------------------------------------
// Minority in the save stream of a software close. The close goes on as the
// close of the forward recovery and keeps its counted cause.
void test_tmr3_capture_minority(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 8000;
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int core = o.source < 0 ? 0 : o.source % 3;
  Watch watch;
  watch_cycles(h, watch);

  if (start_triple(h)) {
    h.run(2000);
    wait_outside_window(h);
    check_together(h, watch, h.now());
    constexpr uint32_t SOFTWARE = 3;
    uint32_t closes             = read_register(h, reg::CLOSE_COUNT + 4 * SOFTWARE);
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    h.run_until([&] { return h.core(core).out().save_valid; }, 4000, "the save stream of the close");
    h.run(o.seed % 40);
    h.flip_output(core, output_bit("save.data[17]"), h.now() + 1);
    watch.armed = true;
    h.finish(expected, false);
    h.run_until([&] { return !watch.masked || watch.resumed; }, 3000, "the resume of the forward recovery");
    check_forward_bound(h, watch);
    check_open_throughout(h, watch, "a minority in the capture");
    check_after_forward(h, core, watch.commits_at_resume);
    uint32_t after = read_register(h, reg::CLOSE_COUNT + 4 * SOFTWARE);
    // The closing commit of the harness is a software close as well
    if (after != closes + 2)
      h.fail("software CLOSE_COUNT " + std::to_string(after) + ", expected " + std::to_string(closes + 2));
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// A no-majority rollback, and a flip of one core during its restore, which
// is taken as a no majority and restarts the recovery.
void test_tmr3_recovery_second(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 8000;
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int first = o.source < 0 ? 0 : o.source % 3;
  int third = (first + 2) % 3;
  Watch watch;
  watch_cycles(h, watch);

  TmrModel model(3);
  model.reset_released();
  model.resume();
  model.step(no_majority());
  model.reset_released();
  TmrOutcome again = model.step(minority_of(third));
  model.reset_released();
  model.resume();

  if (start_triple(h)) {
    h.run(2000 + o.seed * 41 % 1000);
    wait_outside_window(h);
    check_together(h, watch, h.now());
    uint64_t at = h.now() + 1;
    h.flip_output(first, output_bit("axi.ar[20]"), at);
    h.flip_output((first + 1) % 3, output_bit("axi.ar[21]"), at);
    h.run_until([&] { return h.core(third).in_reset(); }, 400, "the reset of the recovery");
    h.run_until([&] { return h.core(third).out().rest_ready && !h.core(third).in_reset(); }, 4000,
                "the restore of the recovery");
    h.run(o.seed % 50);
    h.flip_output(third, output_bit("rest_ready"), h.now() + 1);
    h.run_until([&] { return sequencer_running(h) || h.failstop(); }, 8000, "the end of the recoveries");
    uint32_t recoveries = read_register(h, reg::RECOVERY_COUNT);
    uint32_t count      = fault_count(h);
    std::printf("RECOVERY_COUNT %u, fault count %u, model %s with %u recoveries\n", recoveries, count,
                action_name(again.action), model.recoveries());
    if (recoveries != model.recoveries())
      h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected " + std::to_string(model.recoveries()));
    if (count != model.fault_count())
      h.fail("fault count " + std::to_string(count) + ", expected " + std::to_string(model.fault_count()));
    if (read_register(h, reg::RESYNC_COUNT) != 0) h.fail("a forward recovery for a minority inside a recovery");
    if (h.failstop()) h.fail("fail-stop after a second mismatch in a recovery");
    else h.finish(expected, false);
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Split-mode round trip
// ----------------------------------------------------------------------------
// Lock exit, split mode with core 2 held in reset, and lock entry from core
// --source. From core 0 the images must equal the reference. From core 1 the
// program continues from core 1's split-mode state against port 0's memory,
// so the run must end without a fault.
void test_tmr3_split(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = o.cycles ? uint32_t(o.cycles) : 2000;
  program.tcm_16ths     = 0;
  program.device_pm     = 0;
  program.init_tcm      = false;
  program.readback      = false;
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int source = o.source == 1 ? 1 : 0;
  Watch watch;
  watch_cycles(h, watch);

  if (start_triple(h)) {
    h.run(1500 + o.seed * 13 % 500);
    check_together(h, watch, h.now());

    // Lock exit
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    bool split = h.run_until([&] { return read_register(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode");
    if (split) {
      h.set_split(true);
      uint64_t core2_out = 0, cycles = 0;
      h.set_observer([&] {
        cycles++;
        if (h.core_in(2).rst_n || !h.core_in(2).halt_req) core2_out++;
      });
      h.run(2000 + o.seed * 7 % 1000);

      // Lock entry
      uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
      h.set_capture_core(source);
      h.apb_write(reg::CTRL, ctrl | (source ? reg::CTRL_LOCK_SRC : 0));
      h.run_until([&] { return h.core(2).in_reset() && h.core(1).in_reset(); }, 20000, "the lock-entry reset");
      h.set_observer({});
      std::printf("split mode for %llu cycles, core 2 out of reset or without halt in %llu\n",
                  (unsigned long long)cycles, (unsigned long long)core2_out);
      if (core2_out) h.fail("core 2 out of reset or without halt request in split mode");
      h.set_split(false);
      h.run_until([&] { return sequencer_running(h) && !(read_register(h, reg::STATUS) & reg::STATUS_MODE); }, 20000,
                  "lock mode with the fence open");
      h.set_capture_core(0);

      // Three cores together from the same restored state
      Watch after;
      watch_cycles(h, after);
      h.run(1000);
      check_together(h, after, ~0ull);
      if (uint64_t faults = h.fault_status()) h.fail("fault status after a round trip: " + std::to_string(faults));
      if (read_register(h, reg::RECOVERY_COUNT) != 0) h.fail("a recovery in a fault-free round trip");
      if (read_register(h, reg::RESYNC_COUNT) != 0) h.fail("a forward recovery in a fault-free round trip");
      if (source == 0) {
        h.finish(expected, true);
      } else {
        h.run_until([&] { return h.core(0).finished() || h.failstop(); }, 40ull * program.ops + 200000,
                    "the end of the program");
        if (h.failstop()) h.fail("fail-stop after a lock entry from core 1");
        check_together(h, after, ~0ull);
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
  program.ops           = o.cycles ? uint32_t(o.cycles) : 60000;
  program.readback      = false;
  program.init_tcm      = false;
  Harness h(o, program, triple_system(o), argc, argv);

  if (start_triple(h)) {
    uint64_t start  = h.now();
    uint64_t stall0 = read_register(h, reg::STALL_CYCLES);
    uint64_t seen0  = h.observed_stall();
    uint64_t epochs = h.commits();
    h.run_until([&] { return h.core(0).finished(); }, 40ull * program.ops, "the end of the workload");
    uint64_t cycles  = h.now() - start;
    uint64_t stall   = read_register(h, reg::STALL_CYCLES) - stall0;
    uint64_t seen    = h.observed_stall() - seen0;
    double   percent = 100.0 * double(stall) / double(cycles);
    double   seen_percent = 100.0 * double(seen) / double(cycles);
    uint64_t closes  = h.commits() - epochs;
    std::printf("stall workload: %llu cycles, %llu closes\n", (unsigned long long)cycles, (unsigned long long)closes);
    std::printf("  STALL_CYCLES          %llu (%.2f%%)\n", (unsigned long long)stall, percent);
    std::printf("  stall seen at core 0  %llu (%.2f%%), target 3%%\n", (unsigned long long)seen, seen_percent);
    static const char *causes[5] = {"timer", "commit buffer", "undo log", "software", "non-idempotent"};
    for (uint32_t c = 0; c < 5; ++c)
      std::printf("  closes by %-15s %u\n", causes[c], read_register(h, reg::CLOSE_COUNT + 4 * c));
    if (percent > 3.0 || seen_percent > 3.0) h.fail("stall above 3% of cycles");
    if (closes == 0) h.fail("no epoch closed during the stall measurement");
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

// ----------------------------------------------------------------------------
// Block reset at the core ports
// ----------------------------------------------------------------------------
// i_rst_n reaches the core ports without a register, so the readies, valids,
// request lines, halt, resume, save request and reset of all three cores
// are low in the cycle in which it falls. The reset is taken in a capture,
// while the save request and the core resets are high.
void test_tmr3_reset_path(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  program.ops           = 3000;
  Harness h(o, program, triple_system(o), argc, argv);

  if (start_triple(h)) {
    auto saving = [&] {
      for (int c = 0; c < 3; ++c)
        if (!h.core_in(c).save_req || !h.core_in(c).rst_n) return false;
      return true;
    };
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    if (h.run_until(saving, 2000, "the save request of a software close")) {
      h.set_core_reset(true);
      h.cycle();
      for (int c = 0; c < 3; ++c) {
        const CoreIn &in = h.core_in(c);
        std::string high = std::string(in.aw_ready ? " AWREADY" : "") + (in.w_ready ? " WREADY" : "") +
                           (in.b_valid ? " BVALID" : "") + (in.ar_ready ? " ARREADY" : "") +
                           (in.r_valid ? " RVALID" : "") + (in.tcm_ready ? " TCM ready" : "") +
                           (in.tcm_err ? " TCM error" : "") + (in.irq ? " interrupt" : "") +
                           (in.dbg_req ? " debug request" : "") + (in.halt_req ? " halt" : "") +
                           (in.resume ? " resume" : "") + (in.rst_n ? " reset release" : "") +
                           (in.save_req ? " save request" : "") + (in.save_ready ? " save ready" : "") +
                           (in.rest_valid ? " restore valid" : "");
        if (!high.empty())
          h.fail("core " + std::to_string(c) + " keeps" + high + " high in the cycle in which i_rst_n falls");
      }
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Port copy with its B ready held low
// ----------------------------------------------------------------------------
// The B handshake towards the commit buffer takes the majority of the three
// port copies, so a copy whose ready is held low (copy 1, or 2 with --source
// 2) cannot stop the B channel. The program must run to its end with the
// reference images, no forward recovery and B responses taken by the cores
// during the hold.
void test_tmr3_copy_ready(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, triple_system(o), argc, argv);
  int      copy      = o.source == 2 ? 2 : 1;
  uint64_t responses = 0;
  h.set_observer([&] { responses += h.core_in(0).b_valid && h.core_driven(0).b_ready; });

  if (start_triple(h)) {
    svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
    if (!tb_chan_force || !scope) {
      h.fail("the testbench has no tb_chan_force, the copy's ready cannot be held");
    } else {
      svSetScope(scope);
      h.assertions(false);
      if (!tb_chan_force(copy, 1)) h.fail("port copy " + std::to_string(copy) + " refused the force");
      responses = 0;
      h.finish(expected, true);
      std::printf("%llu B responses taken by core 0 with the ready of copy %d held low\n",
                  (unsigned long long)responses, copy);
      if (responses == 0) h.fail("no B response taken with the copy's ready held low");
      if (read_register(h, reg::RESYNC_COUNT) != 0) h.fail("RESYNC_COUNT not zero with one copy's ready held");
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Request lines of the three cores
// ----------------------------------------------------------------------------
// In lock mode every core gets core 0's interrupt, debug request and hold
// lines in the same cycle. An interrupt and a debug request are raised on
// the lock-mode source after the start, and the lines of cores 1 and 2 are
// compared with core 0's in every cycle.
void test_tmr3_lines(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  Harness h(o, program, triple_system(o), argc, argv);

  if (start_triple(h)) {
    uint64_t    start  = h.now();
    uint64_t    raised = 0;
    std::string differ;
    h.add_irq({start + 100, 3, 400});
    h.add_debug({start + 700, 0, 200});
    h.set_observer([&] {
      const CoreIn &lead = h.core_in(0);
      raised += lead.irq != 0 || lead.dbg_req;
      for (int c = 1; c < 3 && differ.empty(); ++c) {
        const CoreIn &in = h.core_in(c);
        if (in.irq == lead.irq && in.dbg_req == lead.dbg_req && in.irq_hold == lead.irq_hold) continue;
        char text[160];
        std::snprintf(text, sizeof text,
                      "cycle %llu: core %d interrupts 0x%llx debug %d hold %d, core 0 0x%llx %d %d",
                      (unsigned long long)h.now(), c, (unsigned long long)in.irq, in.dbg_req, in.irq_hold,
                      (unsigned long long)lead.irq, lead.dbg_req, lead.irq_hold);
        differ = text;
      }
    });
    h.run(1500);
    h.set_observer({});
    std::printf("interrupt or debug request high at core 0 in %llu cycles\n", (unsigned long long)raised);
    if (!differ.empty()) h.fail("request lines differ from core 0's, " + differ);
    if (raised == 0) h.fail("no interrupt or debug request reached core 0");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Error output of one core's TCM decoder
// ----------------------------------------------------------------------------
// The error output of core 1's own TCM decoder is held high for the two
// cycles after a TCM read that the cores take. An uncorrectable word in one
// core's decoder is that core's minority, so TCM_RD must stay clear.
void test_tmr3_decoder_flag(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = triple_workload(o);
  Harness h(o, program, triple_system(o), argc, argv);

  if (start_triple(h)) {
    svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
    bool    taken = h.run_until(
        [&] {
          const CoreOut &out = h.core_driven(0);
          return out.tcm_req && !out.tcm_we && h.core_in(0).tcm_ready;
        },
        20000, "a TCM read in lock mode");
    if (!tb_chan_force || !scope) {
      h.fail("the testbench has no tb_chan_force, the decoder output cannot be held");
    } else if (taken) {
      svSetScope(scope);
      h.assertions(false);
      if (!tb_chan_force(3, 1)) h.fail("core 1's TCM decoder refused the force");
      h.run(2);
      svSetScope(scope);
      tb_chan_force(3, 0);
      h.assertions(true);
      h.run(300);
      if (h.fault_status() >> SRC_TCM_RD & 1) h.fail("TCM_RD raised by one core's decoder");
    }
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
    r["tmr3_reset_path"] = test_tmr3_reset_path;
    r["tmr3_copy_ready"] = test_tmr3_copy_ready;
    r["tmr3_lines"]      = test_tmr3_lines;
    r["tmr3_decoder_flag"] = test_tmr3_decoder_flag;
    r["tmr3_stall"]      = test_tmr3_stall;
    r["tmr3_forward_step"]     = test_tmr3_forward_step;
    r["tmr3_permanent"]        = test_tmr3_permanent;
    r["tmr3_cmp_stuck"]        = test_tmr3_cmp_stuck;
    r["tmr3_tcm_decoder"]      = test_tmr3_tcm_decoder;
    r["tmr3_capture_minority"] = test_tmr3_capture_minority;
    r["tmr3_recovery_second"]  = test_tmr3_recovery_second;
    r["tmr3_split"]            = test_tmr3_split;
  }
} triple_registrar;

}  // namespace
