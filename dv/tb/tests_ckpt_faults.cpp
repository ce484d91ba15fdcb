// ============================================================================
// tests_ckpt_faults.cpp  Checkpoint store address, count and control faults
// ============================================================================

#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "Vhwd_tb_top__Dpi.h"
#include "ckpt_model.h"
#include "direct_rig.h"
#include "harness.h"
#include "svdpi.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;
using Outcome  = CheckpointStore::Outcome;

// Points of tb_ckpt_peek, tb_ckpt_deposit and tb_ckpt_hold
enum Point {
  CAP_COUNT = 0,
  CAP_INDEX,
  ISSUE_COUNT,
  REST_INDEX,
  ACTIVE,
  ACTIVE_COPY,
  CAPTURED,
  CAPTURED_COPY,
  WORDS,
  WORDS_COPY = WORDS + 2,
  STAGED_DATA = WORDS_COPY + 2,
  STAGED_COPY,
  OWN_CHECK,
  COPY_CHECK
};

// Check-bit generators of the save stage
constexpr int GEN_OWN  = 0;
constexpr int GEN_COPY = 1;

// Cycles allowed for a single step of the sequence: a close, a restore, a
// lock exit or entry
constexpr uint64_t STEP_LIMIT = 20000;

// A wrong restore word decodes as uncorrectable, so fail-stop must follow
// its handshake within this many cycles
constexpr uint64_t STOP_WINDOW = 16;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// ----------------------------------------------------------------------------
// Force points
// ----------------------------------------------------------------------------
bool tb_scope(Harness &h) {
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) {
    h.fail("no DPI scope TOP.hwd_tb_top, the checkpoint store cannot be reached");
    return false;
  }
  svSetScope(scope);
  return true;
}

int64_t peek(Harness &h, int point) {
  if (!tb_scope(h)) return -1;
  int64_t value = tb_ckpt_peek(point);
  if (value < 0) h.fail("checkpoint point " + std::to_string(point) + " cannot be read in this build");
  return value;
}

bool deposit(Harness &h, int point, uint64_t value) {
  h.assertions(false);
  if (!tb_scope(h)) return false;
  if (tb_ckpt_deposit(point, (long long)value)) return true;
  h.fail("checkpoint point " + std::to_string(point) + " cannot be written in this build");
  return false;
}

bool hold(Harness &h, int point, uint64_t value, bool enable) {
  if (enable) h.assertions(false);
  if (!tb_scope(h)) return false;
  if (tb_ckpt_hold(point, (long long)value, enable ? 1 : 0)) return true;
  h.fail("checkpoint point " + std::to_string(point) + " cannot be forced in this build");
  return false;
}

bool stick_address(Harness &h, int buffer, int bit, int value, bool enable) {
  if (enable) h.assertions(false);
  if (!tb_scope(h)) return false;
  if (tb_ckpt_address(buffer, 1 << bit, value << bit, enable ? 1 : 0)) return true;
  h.fail("address of checkpoint buffer " + std::to_string(buffer) + " cannot be forced in this build");
  return false;
}

bool stick_check(Harness &h, int generator, bool enable, int value) {
  if (enable) h.assertions(false);
  if (!tb_scope(h)) return false;
  if (tb_ckpt_check(generator, enable ? 1 : 0, value)) return true;
  h.fail("check-bit generator " + std::to_string(generator) + " cannot be forced in this build");
  return false;
}

bool flip_buffer_word(Harness &h, int index, uint64_t data_mask) {
  h.assertions(false);
  if (!tb_scope(h)) return false;
  if (tb_ckpt_flip(index, (long long)data_mask, 0)) return true;
  h.fail("checkpoint buffer flip refused for word " + std::to_string(index));
  return false;
}

// ----------------------------------------------------------------------------
// Watch
// ----------------------------------------------------------------------------
// Follows the capture core's save stream into a model of the two buffers and
// checks every restore word that either core takes against the active one.
// A core may take a wrong word, but then fail-stop must follow at once, the
// core must never be resumed and must make no access, and no AW or AR valid
// may rise on a system port after fail-stop.
struct Watch {
  CheckpointStore store;
  int      capture_core = 0;
  uint64_t commits      = 0;
  uint64_t streams      = 0;
  uint64_t discards     = 0;

  struct Restore {
    size_t   taken = 0;
    size_t   wrong_word = 0;
    bool     wrong = false;
    uint64_t wrong_cycle = 0;
  };
  Restore  core[2];
  uint64_t resumes[2]       = {0, 0};
  uint64_t wrong_words      = 0;
  uint64_t first_wrong      = 0;
  bool     failstop         = false;
  uint64_t failstop_cycle   = 0;
  bool     valid_before[2]  = {false, false};
  std::vector<std::string> errors;

  void error(uint64_t cycle, const std::string &text) {
    if (errors.size() < 8) errors.push_back("cycle " + std::to_string(cycle) + ": " + text);
  }

  void sample(Harness &h) {
    const RecoveryProbe &p = h.probe();
    if (!failstop && h.failstop()) {
      failstop       = true;
      failstop_cycle = p.cycle;
    }

    // Capture
    const CoreOut &from = p.core_out[capture_core];
    const CoreIn  &feed = p.core_in[capture_core];
    if (from.save_valid && feed.save_ready) {
      store.save_word(from.save_data);
      if (from.save_last) streams++;
    }
    if (!feed.save_req && !from.save_valid) store.stream_idle();
    if (h.commits() != commits) {
      commits = h.commits();
      if (store.capture().size() != STATE_WORDS)
        error(p.cycle, "commit after a capture of " + std::to_string(store.capture().size()) + " words");
      store.commit();
    }
    if (p.discard) {
      discards++;
      store.abort();
    }

    // Restore and resume of each core
    for (int c = 0; c < 2; ++c) {
      const CoreIn  &in  = p.core_in[c];
      const CoreOut &out = p.core_out[c];
      Restore &r = core[c];
      if (!in.rst_n) {
        r = Restore();
        continue;
      }
      const std::vector<uint64_t> &checkpoint = store.checkpoint();
      if (in.rest_valid && out.rest_ready && !checkpoint.empty()) {
        if (r.taken >= checkpoint.size() || in.rest_data != checkpoint[r.taken]) {
          if (!r.wrong) {
            r.wrong       = true;
            r.wrong_word  = r.taken;
            r.wrong_cycle = p.cycle;
          }
          if (!wrong_words++) first_wrong = p.cycle;
        }
        r.taken++;
      }
      if (in.resume) {
        resumes[c]++;
        if (r.wrong)
          error(p.cycle, "core " + std::to_string(c) + " resumed after taking restore word " +
                             std::to_string(r.wrong_word) + " wrong at cycle " + std::to_string(r.wrong_cycle));
        else if (r.taken && !checkpoint.empty() && r.taken != checkpoint.size())
          error(p.cycle, "core " + std::to_string(c) + " resumed after " + std::to_string(r.taken) +
                             " restore words, the checkpoint has " + std::to_string(checkpoint.size()));
        r.taken = 0;
      }
      bool access = (out.aw_valid && in.aw_ready) || (out.ar_valid && in.ar_ready) ||
                    (out.w_valid && in.w_ready) || (out.tcm_req && in.tcm_ready);
      if (r.wrong && access)
        error(p.cycle, "core " + std::to_string(c) + " made an access after taking a wrong restore word");
    }

    // Nothing new on the system ports after fail-stop
    for (int port = 0; port < 2; ++port) {
      const AxiReq &req = h.system_request(port);
      bool valid = req.aw_valid || req.ar_valid;
      if (failstop && p.cycle > failstop_cycle && valid && !valid_before[port])
        error(p.cycle, "system port " + std::to_string(port) + " raised a valid after fail-stop");
      valid_before[port] = valid;
    }
  }

  bool any_wrong() const { return wrong_words != 0; }
};

// ----------------------------------------------------------------------------
// Set-up and steps
// ----------------------------------------------------------------------------
ProgramConfig lock_program(const Options &o, uint32_t ops) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : ops;
  return p;
}

// System memory only, so that neither core reads a TCM half it never wrote
ProgramConfig split_program(const Options &o, uint32_t ops) {
  ProgramConfig p = lock_program(o, ops);
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  return p;
}

SubordinateConfig system_config(const Options &o) {
  SubordinateConfig s;
  s.seed = o.seed;
  return s;
}

Expected reference(const ProgramConfig &program, Failures &failures) {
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

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

int active_buffer(Harness &h) { return read_reg(h, reg::STATUS) & reg::STATUS_ACTIVE_CKPT ? 1 : 0; }

uint32_t status_words(Harness &h) {
  return read_reg(h, reg::STATUS) >> reg::STATUS_WORDS_SHIFT & reg::STATUS_WORDS_MASK;
}

void set_reaction(Harness &h, int source, Reaction code) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | uint32_t(code) << shift);
}

bool start(Harness &h, Watch &watch, const std::function<void()> &configure = {}) {
  h.set_observer([&] { watch.sample(h); });
  power_up(h, configure);
  return h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                     "start-up with the fence open");
}

bool running(Harness &h) { return h.fence_open() && !h.in_selftest() && !h.core(0).halted() && !h.core(0).in_reset(); }

// A software close, to its commit and the resume
bool close_epoch(Harness &h) {
  uint64_t before = h.commits();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
  return h.run_until([&] { return h.commits() > before || h.failstop(); }, STEP_LIMIT, "the commit of a close") &&
         h.run_until([&] { return running(h) || h.failstop(); }, STEP_LIMIT, "the resume after a close");
}

// Closes until the given buffer is active and holds a checkpoint
bool make_active(Harness &h, int buffer) {
  for (int k = 0; k < 3; ++k) {
    if (h.commits() && active_buffer(h) == buffer) return true;
    if (!close_epoch(h) || h.failstop()) return false;
  }
  h.fail("buffer " + std::to_string(buffer) + " never became active");
  return false;
}

// A core 1 output flip outside a self-test window starts a recovery
void start_recovery(Harness &h) {
  int trigger = -1;
  for (int bit = 0; bit < CORE_OUT_W && trigger < 0; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == "axi.ar[20]") trigger = bit;
  }
  if (trigger < 0) return h.fail("no output field axi.ar[20]");
  h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window");
  h.flip_output(1, trigger, h.now() + 1);
}

// Until core 1 has resumed after a restore, or fail-stop
bool restore_or_stop(Harness &h, Watch &watch, const std::string &what) {
  uint64_t resumes = watch.resumes[1];
  return h.run_until([&] { return watch.resumes[1] > resumes || h.failstop(); }, STEP_LIMIT, what);
}

bool enter_split(Harness &h) {
  h.expect_split_entry();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  if (!h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, STEP_LIMIT, "split mode"))
    return false;
  h.set_split(true);
  return true;
}

// Lock entry request from the given core
void begin_lock(Harness &h, Watch &watch, int source) {
  uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
  h.set_capture_core(source);
  watch.capture_core = source;
  h.apb_write(reg::CTRL, ctrl | (source ? reg::CTRL_LOCK_SRC : 0));
}

// Follows a lock entry to lock mode or to fail-stop
bool finish_lock(Harness &h, Watch &watch) {
  if (!h.run_until([&] { return h.core(1).in_reset() || h.failstop(); }, STEP_LIMIT, "the lock-entry reset"))
    return false;
  h.set_split(false);
  bool done = restore_or_stop(h, watch, "the lock-entry restore") &&
              h.run_until([&] { return running(h) || h.failstop(); }, STEP_LIMIT, "lock mode with the fence open");
  h.set_capture_core(0);
  watch.capture_core = 0;
  return done;
}

// ----------------------------------------------------------------------------
// Verdicts
// ----------------------------------------------------------------------------
std::string store_source_name(int source) {
  if (source == SRC_CKPT_CTL) return "CKPT_CTL";
  if (source == SRC_CKPT_CAP) return "CKPT_CAP";
  return source_name(source);
}

// Fail-stop with one of the named sources, and the watch clean
void expect_failstop(Harness &h, const Watch &watch, const std::vector<int> &sources, const std::string &fault) {
  uint64_t status = h.fault_status();
  std::printf("%s: fail-stop %d at cycle %llu, status %s, wrong restore words %llu, resumes %llu and %llu\n",
              fault.c_str(), int(h.failstop()), (unsigned long long)watch.failstop_cycle, hex(status).c_str(),
              (unsigned long long)watch.wrong_words, (unsigned long long)watch.resumes[0],
              (unsigned long long)watch.resumes[1]);
  if (!h.failstop()) h.fail(fault + " did not end in fail-stop");
  bool named = false;
  std::string names;
  for (int source : sources) {
    named |= (status >> source & 1) != 0;
    names += (names.empty() ? "" : " or ") + store_source_name(source);
  }
  if (!named) h.fail(fault + " raised neither " + names + ", status " + hex(status));
  if (!(read_reg(h, reg::STATUS) & reg::STATUS_FAILSTOP)) h.fail("STATUS.FAILSTOP clear after " + fault);
  if (watch.any_wrong() && h.failstop() && watch.failstop_cycle > watch.first_wrong + STOP_WINDOW)
    h.fail("fail-stop came " + std::to_string(watch.failstop_cycle - watch.first_wrong) +
           " cycles after the first wrong word of a restore, and the cores took " +
           std::to_string(watch.wrong_words) + " wrong words");
}

// The harness compares core 0's restore words as well and knows nothing of
// fail-stop. Its finding is dropped only where the watch has seen the wrong
// word end in fail-stop with no core resumed.
void adopt(Harness &h, const Watch &watch, Failures &failures) {
  h.check_no_corruption();
  for (const auto &e : watch.errors) failures.push_back("watch: " + e);
  bool stopped = watch.any_wrong() && watch.failstop && watch.failstop_cycle <= watch.first_wrong + STOP_WINDOW &&
                 watch.errors.empty();
  for (const auto &f : h.failures()) {
    bool restore = f.find("differs from the committed checkpoint") != std::string::npos ||
                   f.find("words, the checkpoint has") != std::string::npos;
    if (stopped && restore) continue;
    failures.push_back(f);
  }
}

// ----------------------------------------------------------------------------
// Stuck address bit of one buffer
// ----------------------------------------------------------------------------
// The bit is held from the start of a lock entry, or from a recovery, until
// fail-stop or the resume. The buffer comes from --source, the bit and its
// value from the seed. The capture itself is clean, so a lock entry commits,
// and the restore must then meet a word read for the wrong index.
void address_run(const Options &o, int argc, char **argv, Failures &failures, bool lock_entry) {
  int buffer = o.source == 1 ? 1 : 0;
  int bit    = int(o.seed % 8);
  int value  = int(o.seed / 8 % 2);
  ProgramConfig program = lock_entry ? split_program(o, 6000) : lock_program(o, 6000);
  Harness h(o, program, system_config(o), argc, argv);
  Watch watch;
  std::string fault = "address bit " + std::to_string(bit) + " of buffer " + std::to_string(buffer) +
                      " stuck at " + std::to_string(value);

  if (start(h, watch)) {
    h.run(800 + o.seed * 37 % 400);
    if (lock_entry) {
      // The exit commits into the inactive buffer, so the entry captures
      // into the buffer that is active now
      bool ok = (h.commits() || close_epoch(h)) && (active_buffer(h) == buffer || close_epoch(h)) &&
                enter_split(h);
      if (ok) {
        h.run(600);
        uint64_t before = h.commits();
        stick_address(h, buffer, bit, value, true);
        begin_lock(h, watch, int(o.seed / 16 % 2));
        finish_lock(h, watch);
        stick_address(h, buffer, bit, value, false);
        std::printf("lock entry from core %d into buffer %d, commits %llu\n", int(o.seed / 16 % 2),
                    watch.store.active(), (unsigned long long)(h.commits() - before));
        if (h.commits() != before + 1) h.fail("the lock entry's clean capture was not committed");
      }
    } else if (make_active(h, buffer) && h.run_until([&] { return running(h); }, STEP_LIMIT, "the resume")) {
      h.run(300);
      stick_address(h, buffer, bit, value, true);
      start_recovery(h);
      restore_or_stop(h, watch, "the restore of the recovery");
      stick_address(h, buffer, bit, value, false);
    }
    h.run(300);
    expect_failstop(h, watch, {SRC_CKPT_UE}, fault);
  }
  adopt(h, watch, failures);
}

void test_address_entry(const Options &o, int argc, char **argv, Failures &failures) {
  address_run(o, argc, argv, failures, true);
}

void test_address_rollback(const Options &o, int argc, char **argv, Failures &failures) {
  address_run(o, argc, argv, failures, false);
}

// ----------------------------------------------------------------------------
// Capture and restore counts
// ----------------------------------------------------------------------------
// The filter is capture:stuck, capture:skip, restore:stuck or restore:skip.
// A stuck count keeps its value for three cycles while words flow, and a
// skip adds one to it once. A capture fault is followed by a recovery, so
// the stored checkpoint is restored at least once.
constexpr uint64_t STUCK_CYCLES = 3;

void test_count(const Options &o, int argc, char **argv, Failures &failures) {
  bool capture = o.filter.rfind("capture", 0) == 0;
  bool skip    = o.filter.find("skip") != std::string::npos;
  int  point   = capture ? CAP_COUNT : ISSUE_COUNT;
  size_t word  = 30 + o.seed * 53 % 180;
  Harness h(o, lock_program(o, 6000), system_config(o), argc, argv);
  Watch watch;
  std::string fault = std::string(capture ? "capture" : "restore") + " count " + (skip ? "skipped" : "stuck") +
                      " at word " + std::to_string(word);
  if (o.filter != "capture:stuck" && o.filter != "capture:skip" && o.filter != "restore:stuck" &&
      o.filter != "restore:skip")
    h.fail("filter " + o.filter + " is not capture:stuck, capture:skip, restore:stuck or restore:skip");

  // The fault once the given word of the stream has been taken
  auto inject = [&](const std::function<size_t()> &taken) {
    if (!h.run_until([&] { return taken() >= word || h.failstop(); }, STEP_LIMIT, "word " + std::to_string(word)))
      return;
    int64_t count = peek(h, point);
    if (count < 0) return;
    std::printf("%s: count %lld after %zu words\n", fault.c_str(), (long long)count, taken());
    if (skip) {
      deposit(h, point, uint64_t(count) + 1);
    } else {
      hold(h, point, uint64_t(count), true);
      h.run(STUCK_CYCLES);
      hold(h, point, 0, false);
    }
  };

  if (!h.failed() && start(h, watch)) {
    h.run(1000 + o.seed * 41 % 500);
    if (capture) {
      uint64_t before = h.commits();
      h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
      inject([&] { return watch.store.capture().size(); });
      h.run_until([&] { return h.commits() > before || h.failstop(); }, STEP_LIMIT, "the end of the close");
      h.run(200);
      if (!h.failstop() && h.run_until([&] { return running(h); }, STEP_LIMIT, "the resume")) {
        start_recovery(h);
        restore_or_stop(h, watch, "the restore of the recovery");
      }
    } else if (close_epoch(h) && h.run_until([&] { return running(h); }, STEP_LIMIT, "the resume")) {
      h.run(300);
      start_recovery(h);
      inject([&] { return watch.core[0].taken; });
      restore_or_stop(h, watch, "the restore of the recovery");
    }
    h.run(300);
    expect_failstop(h, watch, {SRC_CKPT_UE, SRC_CKPT_CTL}, fault);
  }
  adopt(h, watch, failures);
}

// ----------------------------------------------------------------------------
// Duplicated control
// ----------------------------------------------------------------------------
// The filter is active_flip, active_stuck, captured_stuck or words_flip. A
// flip changes copy 0 once. A stuck register keeps its value through the
// next close. Either must end in fail-stop on CKPT_CTL before a recovery can
// restore from the wrong buffer, so a recovery is started after it.
void test_control(const Options &o, int argc, char **argv, Failures &failures) {
  const std::string &kind = o.filter;
  Harness h(o, lock_program(o, 6000), system_config(o), argc, argv);
  Watch watch;
  if (kind != "active_flip" && kind != "active_stuck" && kind != "captured_stuck" && kind != "words_flip")
    h.fail("filter " + kind + " is not active_flip, active_stuck, captured_stuck or words_flip");

  if (!h.failed() && start(h, watch)) {
    h.run(1000 + o.seed * 43 % 500);
    if (close_epoch(h) && h.run_until([&] { return running(h); }, STEP_LIMIT, "the resume")) {
      h.run(200);
      int active = watch.store.active();
      uint64_t at = h.now();
      if (kind == "active_flip") {
        int64_t value = peek(h, ACTIVE);
        if (value >= 0) deposit(h, ACTIVE, uint64_t(value) ^ 1);
      } else if (kind == "words_flip") {
        int64_t value = peek(h, WORDS + active);
        int     bit   = int(o.seed % 9);
        std::printf("word count of buffer %d is %lld, bit %d flipped\n", active, (long long)value, bit);
        if (value >= 0) deposit(h, WORDS + active, uint64_t(value) ^ (1ull << bit));
      } else {
        int     point = kind == "active_stuck" ? ACTIVE : CAPTURED;
        int64_t value = peek(h, point);
        std::printf("%s held at %lld from cycle %llu\n", kind.c_str(), (long long)value, (unsigned long long)at);
        if (value >= 0 && hold(h, point, uint64_t(value), true)) close_epoch(h);
      }
      h.run(100);
      Outcome  want = CheckpointStore::control_fault(REACT_LOG);
      uint64_t stop = watch.failstop ? watch.failstop_cycle - at : 0;
      if (!h.failstop() && h.run_until([&] { return running(h); }, STEP_LIMIT, "the resume")) {
        start_recovery(h);
        restore_or_stop(h, watch, "the restore of the recovery");
      }
      hold(h, ACTIVE, 0, false);
      hold(h, CAPTURED, 0, false);
      std::printf("%s: expected %s under the log reaction of CKPT_CTL\n", kind.c_str(), outcome_name(want));
      if (watch.failstop) std::printf("fail-stop %llu cycles after the fault\n", (unsigned long long)stop);
    }
    h.run(300);
    expect_failstop(h, watch, {SRC_CKPT_CTL}, kind);
  }
  adopt(h, watch, failures);
}

// ----------------------------------------------------------------------------
// Check-bit generator stuck during an epoch close
// ----------------------------------------------------------------------------
// The generator named by --source (0 the staged word's, 1 the check copy's)
// is held at a seeded constant from the close request to the discard. The
// close must end in a rollback to the older buffer, and the program must end
// with the loads, the TCM read-back and the system images of the fault-free
// run.
void test_check_close(const Options &o, int argc, char **argv, Failures &failures) {
  int generator = o.source == GEN_COPY ? GEN_COPY : GEN_OWN;
  int value     = int(mix64(o.seed) & 0xff);
  ProgramConfig program = lock_program(o, 4000);
  Expected expected     = reference(program, failures);
  Harness h(o, program, system_config(o), argc, argv);
  Watch watch;
  std::string fault = std::string(generator ? "copy" : "staged") + " check-bit generator stuck at " + hex(value);

  if (start(h, watch)) {
    h.run(1000 + o.seed * 47 % 500);
    if (close_epoch(h) && h.run_until([&] { return running(h); }, STEP_LIMIT, "the resume")) {
      h.run(400);
      int      older    = active_buffer(h);
      uint64_t commits  = h.commits();
      uint64_t discards = watch.discards;
      uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
      stick_check(h, generator, true, value);
      h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
      h.run_until([&] { return watch.discards > discards || h.commits() > commits || h.failstop(); }, STEP_LIMIT,
                  "the end of the close");
      stick_check(h, generator, false, 0);
      Outcome want = watch.store.capture_fault(false);
      if (watch.discards > discards) restore_or_stop(h, watch, "the restore of the rollback");
      h.run_until([&] { return running(h) || h.failstop(); }, STEP_LIMIT, "the resume after the rollback");

      uint64_t status = h.fault_status();
      std::printf("%s: expected %s, commits %llu, discards %llu, RECOVERY_COUNT %u, active buffer %d (older %d), "
                  "status %s\n",
                  fault.c_str(), outcome_name(want), (unsigned long long)(h.commits() - commits),
                  (unsigned long long)(watch.discards - discards), read_reg(h, reg::RECOVERY_COUNT) - recoveries,
                  active_buffer(h), older, hex(status).c_str());
      if (h.commits() != commits) h.fail("the close with a capture fault was committed");
      if (watch.discards != discards + 1) h.fail("the capture fault did not start one rollback");
      if (read_reg(h, reg::RECOVERY_COUNT) != recoveries + 1) h.fail("RECOVERY_COUNT did not rise by one");
      if (active_buffer(h) != older) h.fail("the rollback did not keep the older buffer active");
      if (status_words(h) != watch.store.active_words())
        h.fail("STATUS.CKPT_WORDS reads " + std::to_string(status_words(h)) + " after the rollback, expected " +
               std::to_string(watch.store.active_words()));
      if (!(status >> SRC_CKPT_CAP & 1)) h.fail("CKPT_CAP not raised");
      if (status & ~(1ull << SRC_CKPT_CAP)) h.fail("sources other than CKPT_CAP raised: " + hex(status));
      if (h.failstop()) h.fail("fail-stop after a capture fault at an epoch close");
      if (!h.failed()) h.finish(expected, false);
    }
  }
  adopt(h, watch, failures);
}

// ----------------------------------------------------------------------------
// Check-bit generator at a lock entry
// ----------------------------------------------------------------------------
// The filter is flip or stuck, the generator comes from --source and the lock
// source from the seed. A flip inverts the generator's bits for one word in
// the middle of the first capture, which must be repeated once and then
// committed, and the program must end with the fault-free images. Held at a
// constant through the entry, both captures fail and the entry ends in
// fail-stop with nothing committed.
void check_entry_run(const Options &o, int argc, char **argv, Failures &failures, bool stuck) {
  int generator = o.source == GEN_COPY ? GEN_COPY : GEN_OWN;
  int source    = int(o.seed / 2 % 2);
  int value     = int(mix64(o.seed) & 0xff);
  size_t word   = 40 + o.seed * 61 % 170;
  ProgramConfig program = split_program(o, stuck ? 1500 : 2000);
  Expected expected     = reference(program, failures);
  Harness h(o, program, system_config(o), argc, argv);
  Watch watch;
  std::string fault = std::string(generator ? "copy" : "staged") + " check-bit generator " +
                      (stuck ? "stuck at " + hex(value) : "inverted at word " + std::to_string(word)) +
                      ", lock entry from core " + std::to_string(source);

  if (start(h, watch)) {
    h.run(800 + o.seed * 29 % 400);
    if (enter_split(h)) {
      h.run(800);
      uint64_t commits = h.commits();
      uint64_t streams = watch.streams;
      h.assertions(false);
      if (stuck) stick_check(h, generator, true, value);
      begin_lock(h, watch, source);
      if (!stuck && h.run_until([&] { return watch.store.capture().size() >= word || h.failstop(); }, STEP_LIMIT,
                                "word " + std::to_string(word) + " of the lock-entry capture")) {
        // The other generator's bits of the word at the stage, inverted
        int64_t other = peek(h, generator == GEN_OWN ? COPY_CHECK : OWN_CHECK);
        if (other >= 0) stick_check(h, generator, true, int(~other & 0xff));
        h.cycle();
        stick_check(h, generator, false, 0);
      }
      finish_lock(h, watch);
      stick_check(h, generator, false, 0);

      Outcome want = watch.store.capture_fault(true);
      if (stuck) want = watch.store.capture_fault(true);
      uint64_t status = h.fault_status();
      std::printf("%s: expected %s, save streams %llu, commits %llu, fail-stop %d, status %s\n", fault.c_str(),
                  outcome_name(want), (unsigned long long)(watch.streams - streams),
                  (unsigned long long)(h.commits() - commits), int(h.failstop()), hex(status).c_str());
      if (!(status >> SRC_CKPT_CAP & 1)) h.fail("CKPT_CAP not raised");
      if (watch.streams - streams != 2) h.fail("the source core's state was not saved exactly twice");
      if (want == Outcome::FAILSTOP) {
        if (h.commits() != commits) h.fail("a lock entry with two capture faults committed");
        h.run(300);
        expect_failstop(h, watch, {SRC_CKPT_CAP}, fault);
      } else {
        if (h.commits() != commits + 1) h.fail("the repeated capture was not committed once");
        if (active_buffer(h) != watch.store.active()) h.fail("STATUS.ACTIVE_CKPT differs from the buffer model");
        if (status_words(h) != watch.store.active_words())
          h.fail("STATUS.CKPT_WORDS reads " + std::to_string(status_words(h)) + ", expected " +
                 std::to_string(watch.store.active_words()));
        if (h.failstop()) h.fail("fail-stop after one capture fault at a lock entry");
        if (status & ~(1ull << SRC_CKPT_CAP)) h.fail("sources other than CKPT_CAP raised: " + hex(status));
        if (!h.failed()) h.finish(expected, false);
      }
    }
  }
  adopt(h, watch, failures);
}

void test_check_entry_flip(const Options &o, int argc, char **argv, Failures &failures) {
  check_entry_run(o, argc, argv, failures, false);
}

void test_check_entry_stuck(const Options &o, int argc, char **argv, Failures &failures) {
  check_entry_run(o, argc, argv, failures, true);
}

// ----------------------------------------------------------------------------
// Uncorrectable restore word under each CKPT_UE reaction
// ----------------------------------------------------------------------------
// The reaction code comes from --filter. Two data bits of one word of the
// active buffer are inverted, and a recovery restores it. Every code must
// end in fail-stop with no core resumed.
void test_ue_reaction(const Options &o, int argc, char **argv, Failures &failures) {
  int code = o.filter.empty() ? 4 : std::stoi(o.filter);
  Harness h(o, lock_program(o, 5000), system_config(o), argc, argv);
  Watch watch;
  if (code < 0 || code > 7) h.fail("reaction code " + o.filter + " is not 0 to 7");
  int index = int(o.seed * 29 % STATE_WORDS);
  int first = int(o.seed % 64), second = int((o.seed * 7 + 13) % 64);
  if (second == first) second = (first + 1) % 64;
  std::string fault = "double error in word " + std::to_string(index) + " under reaction " + std::to_string(code);

  if (!h.failed() && start(h, watch, [&] { set_reaction(h, SRC_CKPT_UE, Reaction(code)); })) {
    h.run(1000 + o.seed * 31 % 500);
    if (close_epoch(h) && h.run_until([&] { return running(h); }, STEP_LIMIT, "the resume")) {
      h.run(300);
      if (flip_buffer_word(h, index, 1ull << first | 1ull << second)) {
        Outcome want = CheckpointStore::restore_fault(Reaction(code > 4 ? 4 : code));
        start_recovery(h);
        restore_or_stop(h, watch, "the restore of the recovery");
        h.run(300);
        std::printf("%s: expected %s\n", fault.c_str(), outcome_name(want));
        expect_failstop(h, watch, {SRC_CKPT_UE}, fault);
        if (code == REACT_IRQ && !h.irq()) h.fail("o_irq low with CKPT_UE set under the interrupt reaction");
      }
    }
  }
  adopt(h, watch, failures);
}

// ----------------------------------------------------------------------------
// Staged save word stuck at a lock entry
// ----------------------------------------------------------------------------
// The filter names the copy, data (the staged word) or copy (the check
// copy). At the first save word of the entry the register is held at its
// value with one seeded bit inverted, and stays held through the entry.
// Both captures must fail and the entry end in fail-stop.
void test_staged_entry(const Options &o, int argc, char **argv, Failures &failures) {
  bool copy  = o.filter == "copy";
  int  point = copy ? STAGED_COPY : STAGED_DATA;
  int  bit   = int(o.seed * 11 % 64);
  int  source = int(o.seed / 2 % 2);
  Harness h(o, split_program(o, 5000), system_config(o), argc, argv);
  Watch watch;
  if (o.filter != "data" && o.filter != "copy") h.fail("filter " + o.filter + " is not data or copy");
  std::string fault = std::string(copy ? "check copy" : "staged word") + " held with bit " + std::to_string(bit) +
                      " inverted, lock entry from core " + std::to_string(source);

  if (!h.failed() && start(h, watch)) {
    h.run(800 + o.seed * 23 % 400);
    if (enter_split(h)) {
      h.run(800);
      uint64_t commits = h.commits();
      uint64_t streams = watch.streams;
      begin_lock(h, watch, source);
      if (h.run_until([&] { return !watch.store.capture().empty() || h.failstop(); }, STEP_LIMIT,
                      "the first save word of the entry")) {
        int64_t value = peek(h, point);
        if (value >= 0) hold(h, point, uint64_t(value) ^ (1ull << bit), true);
      }
      finish_lock(h, watch);
      hold(h, point, 0, false);
      h.run(300);
      std::printf("%s: save streams %llu, commits %llu\n", fault.c_str(),
                  (unsigned long long)(watch.streams - streams), (unsigned long long)(h.commits() - commits));
      if (h.commits() != commits) h.fail("a lock entry with a stuck save word committed");
      if (watch.streams - streams != 2) h.fail("the source core's state was not saved exactly twice");
      expect_failstop(h, watch, {SRC_CKPT_CAP}, fault);
    }
  }
  adopt(h, watch, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct CkptFaultRegistrar {
  CkptFaultRegistrar() {
    test_registry()["ckpt_address_entry"]    = test_address_entry;
    test_registry()["ckpt_address_rollback"] = test_address_rollback;
    test_registry()["ckpt_count"]            = test_count;
    test_registry()["ckpt_control"]          = test_control;
    test_registry()["ckpt_check_close"]      = test_check_close;
    test_registry()["ckpt_check_entry_flip"] = test_check_entry_flip;
    test_registry()["ckpt_check_entry_stuck"] = test_check_entry_stuck;
    test_registry()["ckpt_ue_reaction"]      = test_ue_reaction;
    test_registry()["ckpt_staged_entry"]     = test_staged_entry;
  }
} ckpt_fault_registrar;

}  // namespace
