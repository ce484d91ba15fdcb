// ============================================================================
// tests_tmr3_selftest.cpp  Self-test window of the triple-core build
// ============================================================================

#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"
#include "tmr_model.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// Self-test length and the last step whose core outputs are not compared,
// with three cores
constexpr int TEST_STEPS      = 38;
constexpr int LAST_UNCOMPARED = 33;

constexpr uint32_t SHORT_PERIOD   = 256;
constexpr uint32_t DEFAULT_PERIOD = 4096;
constexpr int      CLEAN_WINDOWS  = 8;
constexpr uint64_t MASK_LATENCY   = 5;
constexpr uint64_t FORWARD_LIMIT  = 1500;

constexpr int SEQ_REOPEN = 6;
constexpr int SEQ_RUN    = 10;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig window_workload(const Options &o) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : 2000;
  return p;
}

SubordinateConfig window_system(const Options &o) {
  SubordinateConfig s;
  s.seed = o.seed;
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

// A payload bit of a channel whose valid is low in this cycle, so that the
// flip breaks no handshake rule of the core port
int idle_payload_bit(const CoreOut &out) {
  if (!out.ar_valid) return output_bit("axi.ar[20]");
  if (!out.aw_valid) return output_bit("axi.aw[30]");
  if (!out.save_valid) return output_bit("save.data[17]");
  return -1;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// ----------------------------------------------------------------------------
// Watch of every cycle
// ----------------------------------------------------------------------------
// Step 0 of a window is the first cycle of the comparator's test-busy probe.
struct WindowWatch {
  bool        armed        = false;
  uint64_t    start        = 0;
  bool        busy         = false;
  int         windows      = 0;
  int         wrong_length = 0;
  std::string wrong_what;
  uint64_t    last_end     = 0;

  uint64_t closed       = 0;
  uint64_t first_closed = 0;
  uint64_t pins_stopped = 0;
  uint64_t irq_cycles   = 0;
  uint64_t discards     = 0;

  // Mask seen with no minority expected, and the first mask of one
  bool     minority_armed = false;
  uint64_t stray_mask     = 0;
  uint8_t  stray_value    = 0;
  uint64_t masked_at      = 0;
  uint8_t  mask           = 0;
  uint64_t halt_after     = 0;

  std::array<uint32_t, 3> releases = {0, 0, 0};
  std::array<bool, 3>     in_reset = {true, true, true};
};

void watch_windows(Harness &h, WindowWatch &w) {
  h.set_observer([&h, &w] {
    uint64_t now = h.now();
    for (int c = 0; c < 3; ++c) {
      bool reset = !h.core_in(c).rst_n;
      if (w.in_reset[size_t(c)] && !reset) w.releases[size_t(c)]++;
      w.in_reset[size_t(c)] = reset;
    }

    // Window lengths
    if (h.in_selftest() && !w.busy) w.start = now;
    if (!h.in_selftest() && w.busy) {
      w.windows++;
      w.last_end = now;
      uint64_t length = now - w.start;
      if (length != uint64_t(TEST_STEPS) && !w.wrong_length++)
        w.wrong_what = "window from cycle " + std::to_string(w.start) + " lasted " + std::to_string(length) +
                       " cycles";
    }
    w.busy = h.in_selftest();

    // Fence, pins, interrupts and rollbacks from the end of the start-up
    if (!w.armed) return;
    if (!h.fence_open() && !h.in_selftest() && h.seq_state() != SEQ_REOPEN) {
      if (!w.closed) w.first_closed = now;
      w.closed++;
    }
    if (!h.pins_toggling(1)) w.pins_stopped++;
    if (h.irq() || h.nmi()) w.irq_cycles++;
    if (h.probe().discard) w.discards++;

    // The mask is sampled in the cycle before now
    uint8_t mask = h.core_mask();
    if (mask && !w.minority_armed && !w.stray_mask) {
      w.stray_mask  = now - 1;
      w.stray_value = mask;
    }
    if (mask && w.minority_armed && !w.masked_at) {
      w.masked_at = now - 1;
      w.mask      = mask;
    }
    if (w.masked_at && !w.halt_after && h.core_in(0).halt_req) w.halt_after = now;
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

bool running(Harness &h) { return h.seq_state() == SEQ_RUN && h.fence_open() && !h.in_selftest(); }

// Runs to step 0 of the next periodic self-test, which starts with no halt
// requested and no core masked.
bool periodic_window(Harness &h) {
  for (int attempt = 0; attempt < 16; ++attempt) {
    if (!h.run_until([&] { return running(h) && !h.core_mask(); }, 4000, "running cores outside a self-test"))
      return false;
    if (!h.run_until([&] { return h.in_selftest(); }, 4 * SHORT_PERIOD, "a self-test window")) return false;
    if (!h.core_in(0).halt_req && !h.core_mask()) return true;
  }
  h.fail("no periodic self-test in 16 windows");
  return false;
}

// ----------------------------------------------------------------------------
// Status against the model
// ----------------------------------------------------------------------------
struct ModelTrack {
  TmrModel model{3};
  uint64_t commits = 0;

  void catch_up(Harness &h) {
    for (; commits < h.commits(); ++commits) model.commit();
  }
};

void check_status(Harness &h, ModelTrack &track, const std::string &when) {
  track.catch_up(h);
  const TmrModel &model = track.model;
  uint64_t faults   = h.fault_status();
  uint32_t status   = read_register(h, reg::CORE_STATUS);
  uint32_t resyncs  = read_register(h, reg::RESYNC_COUNT);
  uint32_t recovers = read_register(h, reg::RECOVERY_COUNT);
  uint32_t state    = read_register(h, reg::STATUS);
  if (faults != model.status()) h.fail("fault status " + hex(faults) + ", expected " + hex(model.status()) + when);
  if (status != model.core_status())
    h.fail("CORE_STATUS " + hex(status) + ", expected " + hex(model.core_status()) + when);
  if (resyncs != model.resyncs())
    h.fail("RESYNC_COUNT " + std::to_string(resyncs) + ", expected " + std::to_string(model.resyncs()) + when);
  if (recovers != 0) h.fail("RECOVERY_COUNT " + std::to_string(recovers) + when);
  if (state >> 8 & 7) h.fail("fault count " + std::to_string(state >> 8 & 7) + when);
  if (state >> 1 & 1) h.fail("STATUS.FAILSTOP set" + when);
  if (!(state >> 2 & 1)) h.fail("STATUS.FENCE_OPEN clear" + when);
  uint32_t first = read_register(h, reg::FCU_FIRST);
  if ((first >> 31 & 1) != (faults != 0))
    h.fail("FCU_FIRST " + hex(first) + " with fault status " + hex(faults) + when);
}

// ----------------------------------------------------------------------------
// Fault-free windows
// ----------------------------------------------------------------------------
// Each window must keep its length and count once in SELFTEST_COUNT, and
// none of its steps may reach a mask, a source, a count or an interrupt.
void clean_windows(Harness &h, WindowWatch &w, ModelTrack &track) {
  if (!h.run_until([&] { return w.windows > 0 && running(h); }, 4 * SHORT_PERIOD, "the first periodic window"))
    return;
  int      first  = w.windows;
  uint32_t before = read_register(h, reg::SELFTEST_COUNT);
  if (!h.run_until([&] { return w.windows >= first + CLEAN_WINDOWS && running(h); },
                   uint64_t(CLEAN_WINDOWS + 2) * 2 * SHORT_PERIOD, "fault-free self-tests"))
    return;
  uint32_t after = read_register(h, reg::SELFTEST_COUNT);
  int      seen  = w.windows - first;
  std::printf("fault-free: %d windows, SELFTEST_COUNT %u to %u\n", seen, before, after);
  if (after - before != uint32_t(seen))
    h.fail("SELFTEST_COUNT rose by " + std::to_string(after - before) + " over " + std::to_string(seen) +
           " self-tests");
  if (w.stray_mask)
    h.fail("core mask " + hex(w.stray_value) + " at cycle " + std::to_string(w.stray_mask) + " in a fault-free run");
  check_status(h, track, " after fault-free self-tests");
}

// ----------------------------------------------------------------------------
// Flips at the edge of the window
// ----------------------------------------------------------------------------
// The flip in the last uncompared step must leave no trace.
void flip_uncompared(Harness &h, WindowWatch &w, ModelTrack &track, int core) {
  if (!periodic_window(h)) return;
  uint64_t start = h.now();
  h.run(LAST_UNCOMPARED);
  if (!h.in_selftest()) {
    h.fail("window from cycle " + std::to_string(start) + " ended before step " + std::to_string(LAST_UNCOMPARED));
    return;
  }
  int bit = idle_payload_bit(h.core(core).out());
  if (bit < 0) {
    h.fail("core " + std::to_string(core) + " has AR, AW and save valids high in step " +
           std::to_string(LAST_UNCOMPARED));
    return;
  }
  h.flip_output(core, bit, h.now());
  std::printf("core %d: flip of bit %d in step %d at cycle %llu\n", core, bit, LAST_UNCOMPARED,
              (unsigned long long)h.now());
  h.run_until([&] { return !h.in_selftest(); }, 64, "the end of the window");
  h.run(16);
  if (w.stray_mask)
    h.fail("core mask " + hex(w.stray_value) + " at cycle " + std::to_string(w.stray_mask) +
           " after a flip of core " + std::to_string(core) + " in step " + std::to_string(LAST_UNCOMPARED));
  check_status(h, track, " after a flip of core " + std::to_string(core) + " in the last uncompared step");
}

// The flip in the first compared step is a minority: the core is masked, the
// test goes on, the forward recovery starts after its reopen and the fence
// stays open.
void flip_compared(Harness &h, WindowWatch &w, ModelTrack &track, int core) {
  if (!periodic_window(h)) return;
  uint64_t start = h.now();
  h.run(LAST_UNCOMPARED + 1);
  if (!h.in_selftest()) {
    h.fail("window from cycle " + std::to_string(start) + " ended before step " +
           std::to_string(LAST_UNCOMPARED + 1));
    return;
  }
  uint64_t at  = h.now();
  int      bit = idle_payload_bit(h.core(core).out());
  if (bit < 0) {
    h.fail("core " + std::to_string(core) + " has AR, AW and save valids high in step " +
           std::to_string(LAST_UNCOMPARED + 1));
    return;
  }
  track.catch_up(h);
  h.flip_output(core, bit, at);
  w.minority_armed = true;
  w.masked_at      = 0;
  w.halt_after     = 0;
  TmrOutcome outcome = track.model.step(VerdictResult{Verdict::MINORITY, core});
  if (outcome.action != TmrAction::FORWARD)
    h.fail(std::string("model gives ") + action_name(outcome.action) + " for a minority of core " +
           std::to_string(core));

  h.run_until([&] { return w.masked_at != 0; }, 64, "the mask of core " + std::to_string(core));
  uint64_t window_end = w.last_end;
  h.run_until([&] { return !h.in_selftest(); }, 64, "the end of the window");
  if (w.last_end > window_end) window_end = w.last_end;
  bool resumed = h.run_until([&] { return running(h) && !h.core_mask(); }, FORWARD_LIMIT + 200,
                             "the end of the forward recovery");
  std::printf("core %d: flip of bit %d in step %d at cycle %llu, mask 0x%x from cycle %llu, window ended %llu, "
              "halt %llu, resumed %llu\n",
              core, bit, LAST_UNCOMPARED + 1, (unsigned long long)at, w.mask, (unsigned long long)w.masked_at,
              (unsigned long long)window_end, (unsigned long long)w.halt_after, (unsigned long long)h.now());

  std::string what = " after a flip of core " + std::to_string(core) + " in the first compared step";
  if (!w.masked_at) {
    h.fail("core " + std::to_string(core) + " not masked" + what);
  } else {
    if (w.mask != 1u << core) h.fail("mask " + hex(w.mask) + what + ", expected " + hex(1u << core));
    if (w.masked_at > at + MASK_LATENCY)
      h.fail("mask " + std::to_string(w.masked_at - at) + " cycles" + what + ", bound " +
             std::to_string(MASK_LATENCY));
  }
  if (w.halt_after && w.halt_after <= window_end)
    h.fail("halt requested at cycle " + std::to_string(w.halt_after) + ", before the end of the window" + what);
  w.minority_armed = false;
  if (!resumed) return;
  track.catch_up(h);
  track.model.resume();
  check_status(h, track, what);
}

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
void test_tmr3_selftest_window(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program = window_workload(o);
  Expected expected     = reference_run(program, failures);
  Harness h(o, program, window_system(o), argc, argv);
  WindowWatch w;
  ModelTrack  track;
  watch_windows(h, w);
  track.model.reset_released();
  track.model.resume();

  if (start_triple(h)) {
    w.armed = true;
    h.apb_write(reg::SELFTEST_PERIOD, SHORT_PERIOD);
    track.commits = h.commits();
    clean_windows(h, w, track);

    for (int core = 0; core < 3 && !h.failed(); ++core) {
      flip_uncompared(h, w, track, core);
      if (!h.failed()) flip_compared(h, w, track, core);
    }
    h.apb_write(reg::SELFTEST_PERIOD, DEFAULT_PERIOD);

    h.finish(expected, false);
    std::printf("%d windows, fence closed outside them %llu cycles, pins stopped %llu, interrupt %llu, "
                "discards %llu\n",
                w.windows, (unsigned long long)w.closed, (unsigned long long)w.pins_stopped,
                (unsigned long long)w.irq_cycles, (unsigned long long)w.discards);
    if (w.wrong_length)
      h.fail(std::to_string(w.wrong_length) + " windows not " + std::to_string(TEST_STEPS) + " cycles long, " +
             w.wrong_what);
    if (w.closed)
      h.fail("fence closed outside the self-test window and REOPEN for " + std::to_string(w.closed) +
             " cycles from cycle " + std::to_string(w.first_closed));
    if (w.pins_stopped) h.fail("fail-safe pins stopped in " + std::to_string(w.pins_stopped) + " cycles");
    if (w.irq_cycles) h.fail("interrupt or NMI high in " + std::to_string(w.irq_cycles) + " cycles");
    if (w.discards) h.fail("rollback in " + std::to_string(w.discards) + " cycles");
    if (h.failstop()) h.fail("fail-stop");
    // Start-up, and step 8 of each forward recovery
    for (int c = 0; c < 3; ++c)
      if (w.releases[size_t(c)] != 1 + track.model.resyncs())
        h.fail("core " + std::to_string(c) + " left reset " + std::to_string(w.releases[size_t(c)]) + " times");
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

struct WindowRegistrar {
  WindowRegistrar() { test_registry()["tmr3_selftest_window"] = test_tmr3_selftest_window; }
} window_registrar;

}  // namespace
