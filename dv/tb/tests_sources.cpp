// ============================================================================
// tests_sources.cpp  Every fault source under every reaction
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

constexpr uint32_t STATUS_FAULT_SHIFT = 8;
constexpr uint32_t STATUS_FAULT_MASK  = 7;
constexpr uint32_t FIRST_VALID        = 1u << 31;
constexpr uint64_t SELFTEST_BIT       = 1ull << SRC_SELFTEST;
constexpr uint64_t CMP_BITS           = 1ull << SRC_CMP0 | 1ull << SRC_CMP1;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig source_workload(const Options &o, uint32_t ops) {
  ProgramConfig p;
  p.seed          = o.seed;
  p.ops           = o.cycles ? uint32_t(o.cycles) : ops;
  p.ready_drop_pm = uint32_t(o.core_backpressure * 1000 + 0.5);
  return p;
}

// System memory only, so that split mode reads no TCM half it never wrote
ProgramConfig source_split_workload(const Options &o, uint32_t ops) {
  ProgramConfig p = source_workload(o, ops);
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  return p;
}

SubordinateConfig source_system(const Options &o) {
  SubordinateConfig s;
  s.seed         = o.seed;
  s.ready_chance = 1.0 - o.backpressure;
  s.valid_chance = 1.0 - o.backpressure / 2;
  return s;
}

Expected source_reference(const ProgramConfig &program, Failures &failures) {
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

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

std::string label(int source) { return std::string(source_name(source)) + " (" + std::to_string(source) + ")"; }

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

uint32_t fault_count(Harness &h) { return read_reg(h, reg::STATUS) >> STATUS_FAULT_SHIFT & STATUS_FAULT_MASK; }

uint32_t recovery_count(Harness &h) { return read_reg(h, reg::RECOVERY_COUNT); }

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

// Injection held for a few cycles, as a transient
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

// Block reset, both domains with the reference domain released first, or
// the core domain alone
void block_reset(Harness &h, const std::function<void()> &configure, bool core_only = false) {
  h.set_observer({});
  h.set_core_reset(true);
  if (core_only) {
    h.run(20);
  } else {
    h.set_ref_reset(true);
    h.run(140);
    h.set_ref_reset(false);
    h.run(10);
  }
  h.reset_system_space();
  h.set_core_reset(false);
  h.set_split(false);
  h.regs().reset();
  h.release().reset();
  h.clear_checkpoint();
  if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
  // Reference-domain registers answer PSLVERR until the core domain sees
  // the end of the reference reset.
  if (!core_only) h.run(100);
  if (configure) configure();
}

bool wait_running(Harness &h) {
  bool ok = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                        "start-up with the fence open");
  if (ok) {
    if (uint64_t status = h.fault_status()) {
      h.fail("fault status " + hex(status) + " after start-up");
      clear_status(h);
    }
  }
  return ok;
}

// A close has been counted under a cause and has not committed
bool close_under_way(Harness &h) {
  uint32_t closes = 0;
  for (uint32_t cause = 0; cause < 5; ++cause) closes += read_reg(h, reg::CLOSE_COUNT + 4 * cause);
  return closes > read_reg(h, reg::EPOCH_COUNT);
}

bool enter_split(Harness &h) {
  h.expect_split_entry();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  if (!h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) return false;
  h.set_split(true);
  return true;
}

// "first-last" after the colon of the filter, all sources when absent
struct Slice {
  std::string mode;
  int first = 0;
  int last  = NUM_SRC - 1;
};

Slice parse_slice(Harness &h, const std::string &filter) {
  Slice slice;
  size_t colon = filter.find(':');
  slice.mode   = filter.substr(0, colon);
  if (colon != std::string::npos) {
    std::string range = filter.substr(colon + 1);
    size_t dash       = range.find('-');
    slice.first       = std::atoi(range.substr(0, dash).c_str());
    slice.last        = dash == std::string::npos ? slice.first : std::atoi(range.substr(dash + 1).c_str());
  }
  if (slice.first < 0 || slice.last >= NUM_SRC || slice.first > slice.last) {
    h.fail("bad source range in filter " + filter);
    slice.last = slice.first - 1;
  }
  return slice;
}

// ----------------------------------------------------------------------------
// Level reactions
// ----------------------------------------------------------------------------
// Each source is injected, checked, released and cleared in turn under the
// reaction of the pass, while the program runs. The model gives the lines
// from the status that was read back.
void walk_levels(Harness &h, Random &random, const std::vector<Reaction> &levels, const char *where) {
  RegisterModel defaults;
  for (Reaction reaction : levels) {
    for (int s = 0; s < NUM_SRC && !h.failed(); ++s) {
      std::string what = std::string(where) + " " + label(s) + " reaction " + std::to_string(int(reaction));
      h.run(random.below(60));
      set_reaction(h, s, reaction);
      set_inject(h, s, true);
      h.run(6);
      uint64_t status = h.fault_status();
      if (status != 1ull << s) h.fail(what + ": FCU_STATUS " + hex(status));
      uint32_t first = read_reg(h, reg::FCU_FIRST);
      if (first != (FIRST_VALID | uint32_t(s))) h.fail(what + ": FCU_FIRST " + hex(first));
      FaultOutcome want = expected_outcome(h.regs(), status);
      if (h.irq() != want.irq) h.fail(what + ": o_irq " + std::to_string(h.irq()));
      if (h.nmi() != want.nmi) h.fail(what + ": o_nmi " + std::to_string(h.nmi()));
      if (h.failstop()) h.fail(what + ": fail-stop");
      if (!h.pins_toggling(4)) h.fail(what + ": fail-safe pins stopped");

      set_inject(h, s, false);
      h.run(4);
      clear_status(h);
      h.run(2);
      if (h.fault_status()) h.fail(what + ": FCU_STATUS not clear after the W1C");
      if (h.irq() || h.nmi()) h.fail(what + ": o_irq or o_nmi high after the clear");
      if (read_reg(h, reg::FCU_FIRST) & FIRST_VALID) h.fail(what + ": FCU_FIRST.VALID set after the clear");
      uint32_t addr = reg::FCU_REACT + 4 * uint32_t(s / 8);
      h.apb_write(addr, defaults.value(addr));
    }
  }
}

std::vector<Reaction> levels_of(Harness &h, const std::string &mode) {
  if (mode == "log") return {REACT_LOG};
  if (mode == "irq") return {REACT_IRQ};
  if (mode == "nmi") return {REACT_NMI};
  if (mode == "all") return {REACT_LOG, REACT_IRQ, REACT_NMI};
  h.fail("unknown level " + mode);
  return {};
}

// Filter: log, irq, nmi or all. The program must still end with the image
// of the reference run, with no recovery and a fault count of zero.
void test_src_levels(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p   = source_workload(o, 12000);
  Expected expected = source_reference(p, failures);
  Harness h(o, p, source_system(o), argc, argv);
  Random random(o.seed * 131 + 7);
  block_reset(h, {});
  h.check_lines(true);
  if (wait_running(h)) {
    h.run(200 + random.below(400));
    uint64_t start = h.now();
    walk_levels(h, random, levels_of(h, o.filter), "lock mode");
    std::printf("%s: 64 sources walked in %llu cycles, %llu commits\n", o.filter.c_str(),
                (unsigned long long)(h.now() - start), (unsigned long long)h.commits());
    if (h.core(0).finished()) h.fail("the program ended before the walk did, lengthen it");
    if (uint32_t n = recovery_count(h)) h.fail("RECOVERY_COUNT " + std::to_string(n) + " with no recover reaction");
    if (uint32_t n = fault_count(h)) h.fail("FAULT_COUNT " + std::to_string(n) + " with no recover reaction");
    if (!h.failed()) h.finish(expected, true);
    if (!h.failed() && !h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of the run");
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Recover
// ----------------------------------------------------------------------------
// What one recovery showed at the ports, gathered every cycle
struct RecoverySeen {
  bool     discard      = false;
  bool     cores_reset  = false;
  bool     fence_closed = false;
  bool     pins_stopped = false;
  bool     hold         = false;
  bool     window       = false;
  uint64_t start        = 0;
};

void watch_recovery(Harness &h, RecoverySeen &seen) {
  seen = RecoverySeen{};
  h.set_observer([&h, &seen] {
    if (!seen.discard && h.in_selftest()) seen.window = true;
    if (h.probe().discard && !seen.discard) {
      seen.discard = true;
      seen.start   = h.now();
    }
    if (h.core(0).in_reset() && h.core(1).in_reset()) seen.cores_reset = true;
    if (!h.fence_open()) seen.fence_closed = true;
    if (!h.pins_toggling(1)) seen.pins_stopped = true;
    if (h.probe().core_in[0].irq_hold && h.probe().core_in[1].irq_hold) seen.hold = true;
  });
}

// Software close, waited for until the cores run again
bool software_close(Harness &h) {
  uint64_t before = h.commits();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
  bool done = h.run_until([&] { return h.commits() > before || h.failstop(); }, 30000, "a software close");
  return done && h.run_until([&] { return running(h) || h.failstop(); }, 3000, "the resume after a close");
}

// Filter: "recover:first-last". FAIL_COUNT is 7 and CLEAR_EPOCHS 1 or 2
// from the seed. A software close is made where the model says the next
// recovery would reach the limit, and at random otherwise. Every source of
// the slice starts one recovery in a running program, which must then end
// with the image of the reference run.
void test_src_recover(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p   = source_workload(o, 9000);
  Expected expected = source_reference(p, failures);
  Harness h(o, p, source_system(o), argc, argv);
  Random random(o.seed * 211 + 3);
  Slice slice     = parse_slice(h, o.filter);
  uint32_t policy = (1u + uint32_t(o.seed % 2)) << 8 | 7u;
  FaultPolicyModel model;
  model.configure(policy);
  block_reset(h, [&] {
    h.apb_write(reg::FAULT_POLICY, policy);
    for (int s = slice.first; s <= slice.last; ++s) set_reaction(h, s, REACT_RECOVER);
  });
  h.check_lines(true);
  std::printf("sources %d to %d, FAULT_POLICY %s\n", slice.first, slice.last, hex(policy).c_str());
  if (wait_running(h)) {
    uint64_t synced = h.commits();
    auto sync       = [&] {
      for (; synced < h.commits(); ++synced) model.commit();
    };
    RecoverySeen seen;
    for (int s = slice.first; s <= slice.last && !h.failed() && !h.failstop(); ++s) {
      std::string what = "recover " + label(s);
      h.run(300 + random.below(1200));
      sync();
      bool closed = true;
      for (bool once = random.below(3) == 0; closed && (once || model.at_limit()); once = false) {
        closed = software_close(h);
        sync();
        uint32_t count = fault_count(h);
        if (count != model.count())
          h.fail(what + ": FAULT_COUNT " + std::to_string(count) + " after a close, the model has " +
                 std::to_string(model.count()));
      }
      if (!closed) break;
      if (h.core(0).finished()) {
        h.fail(what + ": the program ended before the walk did, lengthen it");
        break;
      }

      uint32_t recoveries = recovery_count(h);
      uint64_t restores   = h.restores_checked();
      uint64_t commits    = h.commits();
      uint64_t raised     = h.now();
      watch_recovery(h, seen);
      pulse_inject(h, s);
      h.run(4);
      bool back = h.run_until([&] { return running(h) || h.failstop(); }, 8000, "the end of the recovery");
      h.set_observer({});
      // A close that committed between the request and the discard came first
      if (h.commits() != commits) sync();
      bool recovers = model.recover(true);
      if (!back) break;

      if (!recovers) h.fail(what + ": the model expects fail-stop");
      if (h.failstop()) {
        h.fail(what + ": fail-stop at FAULT_COUNT " + std::to_string(model.count() - 1) + ", FAIL_COUNT is 7");
        break;
      }
      if (!seen.discard) h.fail(what + ": no discard of the open epoch");
      if (!seen.cores_reset) h.fail(what + ": cores not held in reset");
      if (!seen.fence_closed) h.fail(what + ": fence not closed");
      if (!seen.pins_stopped) h.fail(what + ": fail-safe pins kept toggling through the recovery");
      if (!seen.hold) h.fail(what + ": no hold line during the recovery");
      if (h.restores_checked() == restores) h.fail(what + ": no checkpoint restored");
      // CMP0 or CMP1 from a self-test cut short by the request is left to
      // src_window.
      uint64_t status  = h.fault_status();
      uint64_t allowed = 1ull << s | (seen.window ? CMP_BITS : 0);
      if (!(status >> s & 1) || (status & ~allowed)) h.fail(what + ": FCU_STATUS " + hex(status));
      if (status & ~(1ull << s)) std::printf("%s: FCU_STATUS %s after a request in a self-test window\n",
                                             what.c_str(), hex(status).c_str());
      uint32_t first = read_reg(h, reg::FCU_FIRST);
      if (first != (FIRST_VALID | uint32_t(s))) h.fail(what + ": FCU_FIRST " + hex(first));
      if (h.irq() || h.nmi()) h.fail(what + ": o_irq or o_nmi after a recover reaction");
      uint32_t now = recovery_count(h);
      if (now != recoveries + 1)
        h.fail(what + ": RECOVERY_COUNT " + std::to_string(now) + ", expected " + std::to_string(recoveries + 1));
      uint32_t count = fault_count(h);
      if (count != model.count())
        h.fail(what + ": FAULT_COUNT " + std::to_string(count) + ", the model has " + std::to_string(model.count()));
      clear_status(h);
      h.run(20);
      if (!h.pins_toggling(16)) h.fail(what + ": fail-safe pins not toggling after the recovery");
      std::printf("%s: discard %llu cycles after the request, running at %llu, FAULT_COUNT %u\n", what.c_str(),
                  (unsigned long long)(seen.start - raised), (unsigned long long)h.now(), count);
    }
    if (!h.failed() && !h.failstop()) h.finish(expected, false);
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Fail-stop
// ----------------------------------------------------------------------------
// System requests after fail-stop: a valid already up may stay until its
// handshake, but no new one may rise.
struct StopWatch {
  bool     window  = false;
  bool     stopped = false;
  uint64_t at      = 0;
  bool     aw_up[2] = {false, false};
  bool     ar_up[2] = {false, false};
  std::vector<std::string> errors;
};

void watch_stop(Harness &h, StopWatch &watch) {
  watch = StopWatch{};
  h.set_observer([&h, &watch] {
    if (!watch.stopped && h.in_selftest()) watch.window = true;
    if (!watch.stopped && h.failstop()) {
      watch.stopped = true;
      watch.at      = h.now();
    }
    for (int port = 0; port < 2; ++port) {
      const AxiReq &req = h.system_request(port);
      if (watch.stopped && h.now() > watch.at && watch.errors.size() < 2) {
        std::string where = " on system port " + std::to_string(port) + " at cycle " + std::to_string(h.now()) +
                            ", fail-stop at " + std::to_string(watch.at);
        if (req.aw_valid && !watch.aw_up[port]) watch.errors.push_back("new AW valid" + where);
        if (req.ar_valid && !watch.ar_up[port]) watch.errors.push_back("new AR valid" + where);
      }
      watch.aw_up[port] = req.aw_valid;
      watch.ar_up[port] = req.ar_valid;
    }
  });
}

void check_stopped(Harness &h, const std::string &what) {
  if (!h.nmi()) h.fail(what + ": o_nmi low after fail-stop");
  if (h.pins_toggling(8)) h.fail(what + ": fail-safe pins still toggle after fail-stop");
  if (!h.core(0).in_reset() || !h.core(1).in_reset()) h.fail(what + ": cores not held in reset after fail-stop");
  if (h.fence_open()) h.fail(what + ": fence open after fail-stop");
  uint32_t status = read_reg(h, reg::STATUS);
  if (!(status & reg::STATUS_FAILSTOP)) h.fail(what + ": STATUS.FAILSTOP clear");
  if (status & reg::STATUS_FENCE_OPEN) h.fail(what + ": STATUS.FENCE_OPEN set");
}

// Filter: "<case>:first-last", with the case one of
//   4 to 7  the reaction code, injection held
//   limit   recover with FAIL_COUNT 1, a pulse
//   exit    recover while a lock exit has the cores halted, a pulse
//   split   recover in split mode, a pulse
//   entry   recover while a lock entry has the cores halted, a pulse
// Every source of the slice gets its own block reset. The fail-stop must
// hold after the injection is released and the status cleared.
// Under a code, a source is injected in a running program when the code and
// the source number add up to a multiple of 4, so that every source meets
// one running fail-stop over the four codes, and at the limit every fourth
// source is.
// The others are injected while the TCM initializes after the core-domain
// reset, which saves its 2,048 cycles. The decode of the code and the count
// is per source, and the stop that follows is one path for all of them.
void test_src_failstop(const Options &o, int argc, char **argv, Failures &failures) {
  bool split_case = o.filter.rfind("split", 0) == 0 || o.filter.rfind("entry", 0) == 0;
  ProgramConfig p = split_case ? source_split_workload(o, 4000) : source_workload(o, 4000);
  Harness h(o, p, source_system(o), argc, argv);
  Random random(o.seed * 389 + 17);
  Slice slice = parse_slice(h, o.filter);
  int code    = std::atoi(slice.mode.c_str());
  bool coded  = code >= 4 && code <= 7;
  if (!coded && slice.mode != "limit" && slice.mode != "exit" && slice.mode != "split" && slice.mode != "entry")
    h.fail("unknown case " + slice.mode);
  uint64_t longest        = 0;
  uint64_t selftest_added = 0;
  uint64_t compare_added  = 0;
  StopWatch watch;
  int in_program = 0;
  for (int s = slice.first; s <= slice.last; ++s) {
    bool early       = coded ? (s + code) % 4 != 0 : slice.mode == "limit" && s % 4 != 0;
    std::string what = slice.mode + " " + label(s) + (early ? " before start-up" : "");
    block_reset(h, [&] {
      if (slice.mode == "limit") h.apb_write(reg::FAULT_POLICY, (h.regs().value(reg::FAULT_POLICY) & ~7u) | 1u);
      set_reaction(h, s, coded ? uint32_t(code) : REACT_RECOVER);
    }, s != slice.first);
    if (early) {
      h.run(random.below(8));
    } else {
      if (!wait_running(h)) break;
      h.run(100 + random.below(500));
      in_program++;
    }
    FaultPolicyModel model;
    model.configure(h.regs().value(reg::FAULT_POLICY));
    bool lock_mode = true;

    if (slice.mode == "split") {
      if (!enter_split(h)) break;
      h.run(200 + random.below(600));
      // The levels still act in split mode, walked once per row
      if (s == slice.first) walk_levels(h, random, {REACT_LOG, REACT_IRQ, REACT_NMI}, "split mode");
      set_reaction(h, s, REACT_RECOVER);
      lock_mode = false;
    } else if (slice.mode == "entry") {
      if (!enter_split(h)) break;
      h.run(200 + random.below(600));
      uint64_t commits = h.commits();
      uint32_t ctrl    = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
      h.apb_write(reg::CTRL, ctrl);
      if (!h.run_until([&] { return h.core(0).halted() && h.core(1).halted(); }, 20000, "the halt of the lock entry"))
        break;
      h.run(random.below(4));
      if (h.commits() != commits) h.fail(what + ": the lock entry committed before its cores were seen halted");
      lock_mode = false;
    } else if (slice.mode == "exit") {
      // A close already under way would hold the cores halted before the
      // exit starts, so the request is made while none is.
      for (int tries = 0; tries < 40 && (close_under_way(h) || !running(h)); ++tries) h.run(200);
      h.expect_split_entry();
      uint64_t request = h.now();
      h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
      if (!h.run_until([&] { return h.core(0).halted(); }, 20000, "the halt of the lock exit")) break;
      std::printf("%s: SPLIT_REQ written at cycle %llu, core 0 halted at %llu\n", what.c_str(),
                  (unsigned long long)request, (unsigned long long)h.now());
      h.run(random.below(6));
      lock_mode = false;
    }

    uint32_t recoveries = recovery_count(h);
    uint64_t raised     = h.now();
    watch_stop(h, watch);
    if (coded) {
      set_inject(h, s, true);
    } else {
      pulse_inject(h, s);
      if (model.recover(lock_mode)) h.fail(what + ": the model expects a recovery");
    }
    bool stopped = h.run_until([&] { return h.failstop(); }, coded ? 40 : 400, "fail-stop");
    // A close that began just before SPLIT_REQ was written makes the request
    // fall before the exit starts, where the specification gives no rule.
    if (!stopped && slice.mode == "exit" && close_under_way(h)) {
      std::printf("%s: a close was under way when SPLIT_REQ was written, the request ran a recovery\n",
                  what.c_str());
      h.set_observer({});
      continue;
    }
    if (!stopped) {
      h.fail(what + ": no fail-stop, request at cycle " + std::to_string(raised) + ", RECOVERY_COUNT " +
             std::to_string(recovery_count(h)) + ", STATUS " + hex(read_reg(h, reg::STATUS)) + ", FCU_STATUS " +
             hex(h.fault_status()));
      break;
    }
    uint64_t stop = h.now();
    longest       = std::max<uint64_t>(longest, stop - raised);
    std::printf("%s: request at cycle %llu, fail-stop seen at %llu\n", what.c_str(), (unsigned long long)raised,
                (unsigned long long)watch.at);
    h.run(20);
    check_stopped(h, what);
    // A self-test that runs into the fail-stop may add SELFTEST, and one cut
    // short by the request may add CMP0 or CMP1. Those cases are left to
    // src_stop_selftest and src_window, so the walk counts them and goes on.
    uint64_t status  = h.fault_status();
    uint64_t allowed = SELFTEST_BIT | (watch.window ? CMP_BITS : 0);
    if (status & ~(1ull << s) & CMP_BITS & allowed) compare_added++;
    if (status & ~(1ull << s) & ~allowed)
      h.fail(what + ": FCU_STATUS " + hex(status) + ", request at cycle " + std::to_string(raised) + ", fail-stop at " +
             std::to_string(stop));
    if (!(status >> s & 1)) h.fail(what + ": not in FCU_STATUS " + hex(status));
    if (s != SRC_SELFTEST && (status & SELFTEST_BIT)) selftest_added++;
    uint32_t first = read_reg(h, reg::FCU_FIRST);
    if (first != (FIRST_VALID | uint32_t(s))) h.fail(what + ": FCU_FIRST " + hex(first));
    FaultOutcome want = expected_outcome(h.regs(), 1ull << s);
    if (coded && (!want.failstop || !want.nmi)) h.fail(what + ": the model gives no fail-stop for the code");
    if (h.irq()) h.fail(what + ": o_irq high with only a fail-stop source set");
    if (uint32_t now = recovery_count(h); now != recoveries)
      h.fail(what + ": RECOVERY_COUNT " + std::to_string(now) + ", expected " + std::to_string(recoveries));

    // Nothing leaves, and the stop outlasts its cause
    h.run(100);
    if (coded) set_inject(h, s, false);
    h.run(4);
    clear_status(h);
    h.run(20);
    status = h.fault_status();
    if (status & ~allowed) h.fail(what + ": FCU_STATUS " + hex(status) + " after the W1C");
    if (s != SRC_SELFTEST && (status & SELFTEST_BIT)) selftest_added++;
    if (!h.failstop()) h.fail(what + ": fail-stop left after the status was cleared");
    check_stopped(h, what + " after the clear");
    h.set_observer({});
    for (const auto &e : watch.errors) h.fail(what + ": " + e);
  }
  std::printf("%s: sources %d to %d, fail-stop at most %llu cycles after the injection write, %llu cycles\n",
              slice.mode.c_str(), slice.first, slice.last, (unsigned long long)longest, (unsigned long long)h.now());
  std::printf("%d sources injected in a running program\n", in_program);
  std::printf("SELFTEST found set %llu times after fail-stop, CMP0 or CMP1 %llu times\n",
              (unsigned long long)selftest_added, (unsigned long long)compare_added);
  h.set_observer({});
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Recover request in a self-test window
// ----------------------------------------------------------------------------
// A recover request on an external pair lands a few cycles into a periodic
// self-test window, alternately with FAIL_COUNT 7 (a recovery) and 1
// (fail-stop). The test's own comparator alarms are no source, so the status
// must hold the pair alone.
void test_src_window(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = source_workload(o, 6000);
  Harness h(o, p, source_system(o), argc, argv);
  Random random(o.seed * 97 + 41);
  int trials = o.injections > 0 ? o.injections : 8;
  for (int k = 0; k < trials; ++k) {
    int s      = SRC_EXT0 + int(random.below(32));
    bool stops = k % 2 == 1;
    std::string what = label(s) + (stops ? " at FAIL_COUNT 1" : " at FAIL_COUNT 7") + ", trial " + std::to_string(k);
    block_reset(h, [&] {
      h.apb_write(reg::FAULT_POLICY, (h.regs().value(reg::FAULT_POLICY) & ~7u) | (stops ? 1u : 7u));
      set_reaction(h, s, REACT_RECOVER);
    }, k != 0);
    if (!wait_running(h)) break;
    h.run(100 + random.below(200));
    h.run_until([&] { return !h.in_selftest(); }, 400, "the end of a self-test window");
    if (!h.run_until([&] { return h.in_selftest() && !h.core(0).in_reset(); }, 6000, "a self-test window")) break;
    h.run(random.below(12));
    bool placed = h.in_selftest();
    uint64_t raised = h.now();
    pulse_inject(h, s);
    if (stops) {
      if (!h.run_until([&] { return h.failstop(); }, 400, "fail-stop")) break;
      h.run(20);
      check_stopped(h, what);
    } else {
      h.run(4);
      if (!h.run_until([&] { return running(h) || h.failstop(); }, 8000, "the end of the recovery")) break;
      if (h.failstop()) h.fail(what + ": fail-stop below the count limit");
      if (uint32_t n = recovery_count(h); n != 1) h.fail(what + ": RECOVERY_COUNT " + std::to_string(n));
    }
    uint64_t status = h.fault_status();
    std::printf("%s: request at cycle %llu, %s, FCU_STATUS %s\n", what.c_str(), (unsigned long long)raised,
                placed ? "in the window" : "after the window", hex(status).c_str());
    if (status != 1ull << s)
      h.fail(what + ": FCU_STATUS " + hex(status) + ", request written at cycle " + std::to_string(raised) +
             (placed ? " in a self-test window" : ""));
    uint32_t first = read_reg(h, reg::FCU_FIRST);
    if (first != (FIRST_VALID | uint32_t(s))) h.fail(what + ": FCU_FIRST " + hex(first));
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Self-test after fail-stop
// ----------------------------------------------------------------------------
// Fail-stop from an external pair, once outside a self-test window and once
// inside one, each followed by two self-test periods. No comparator or fence
// is faulty, so the status must hold the pair alone, and FCU_FIRST name it.
void test_src_stop_selftest(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = source_workload(o, 4000);
  Harness h(o, p, source_system(o), argc, argv);
  Random random(o.seed * 53 + 29);
  int s = SRC_EXT0 + int(o.seed % 32);
  for (int inside = 0; inside < 2; ++inside) {
    std::string what = label(s) + (inside ? " in a self-test window" : " outside a self-test window");
    block_reset(h, [&] { set_reaction(h, s, REACT_FAILSTOP); }, inside != 0);
    if (!wait_running(h)) break;
    h.run(200 + random.below(400));
    if (inside) {
      h.run_until([&] { return h.in_selftest(); }, 6000, "a self-test window");
      h.run(random.below(4));
    } else {
      h.run_until([&] { return !h.in_selftest(); }, 400, "the end of a self-test window");
    }
    bool placed = h.in_selftest() == (inside != 0);
    set_inject(h, s, true);
    if (!h.run_until([&] { return h.failstop(); }, 40, "fail-stop")) break;
    uint64_t stop = h.now();
    h.run(2 * uint64_t(h.regs().value(reg::SELFTEST_PERIOD)) + 500);
    check_stopped(h, what);
    uint64_t status = h.fault_status();
    uint32_t first  = read_reg(h, reg::FCU_FIRST);
    std::printf("%s: fail-stop at cycle %llu, placed %d, FCU_STATUS %s, FCU_FIRST %s\n", what.c_str(),
                (unsigned long long)stop, placed, hex(status).c_str(), hex(first).c_str());
    if (!placed) h.fail(what + ": the injection missed its place");
    if (status != 1ull << s) h.fail(what + ": FCU_STATUS " + hex(status) + " at cycle " + std::to_string(h.now()));
    if (first != (FIRST_VALID | uint32_t(s))) h.fail(what + ": FCU_FIRST " + hex(first));
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct SourcesRegistrar {
  SourcesRegistrar() {
    auto &r                = test_registry();
    r["src_levels"]        = test_src_levels;
    r["src_recover"]       = test_src_recover;
    r["src_failstop"]      = test_src_failstop;
    r["src_stop_selftest"] = test_src_stop_selftest;
    r["src_window"]        = test_src_window;
  }
} sources_registrar;

}  // namespace
