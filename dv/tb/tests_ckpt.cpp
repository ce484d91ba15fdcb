// ============================================================================
// tests_ckpt.cpp  Checkpoint capture and restore path faults
// ============================================================================

#include <cstdio>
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

// Force points of hwd_tb_top
constexpr int POINT_CAPTURE_DATA = 0;
constexpr int POINT_CAPTURE_COPY = 1;
constexpr int POINT_RESTORE      = 2;
// Bit flips in the active checkpoint buffer, one data bit or a data and a
// check bit
constexpr int BUFFER_SINGLE = 3;
constexpr int BUFFER_DOUBLE = 4;

// A wrong restore word is flagged when fail-stop follows within this many
// cycles of its handshake.
constexpr uint64_t FLAG_WINDOW = 16;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig ckpt_workload(const Options &o) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : 20000;
  return p;
}

SubordinateConfig ckpt_system(const Options &o) {
  SubordinateConfig s;
  s.seed = o.seed;
  return s;
}

Expected ckpt_reference(const ProgramConfig &program, Failures &failures) {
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

int output_field_bit(const std::string &name) {
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == name) return bit;
  }
  return -1;
}

bool set_force(Harness &h, int point, uint64_t mask, bool enable) {
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) {
    h.fail("no DPI scope TOP.hwd_tb_top, the checkpoint paths cannot be reached");
    return false;
  }
  svSetScope(scope);
  if (!tb_ckpt_force(point, (long long)mask, enable ? 1 : 0)) {
    h.fail("checkpoint force point " + std::to_string(point) + " refused");
    return false;
  }
  return true;
}

bool flip_buffer(Harness &h, int index, uint64_t data_mask, uint32_t check_mask) {
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) {
    h.fail("no DPI scope TOP.hwd_tb_top, the checkpoint buffers cannot be reached");
    return false;
  }
  svSetScope(scope);
  if (!tb_ckpt_flip(index, (long long)data_mask, int(check_mask))) {
    h.fail("checkpoint buffer flip refused for word " + std::to_string(index));
    return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Restore tracker
// ----------------------------------------------------------------------------
// Keeps its own copy of the committed checkpoint from core 0's compared save
// handshakes and checks every restore word that either core takes.
struct RestoreTracker {
  std::vector<uint64_t> capture;
  std::vector<uint64_t> checkpoint;
  uint64_t commits = 0;
  size_t   index[2] = {0, 0};
  uint64_t restores[2] = {0, 0};
  uint64_t words[2] = {0, 0};
  std::vector<uint64_t> wrong_cycles;
  std::vector<std::string> wrong_text;
  uint64_t failstop_cycle = 0;
  bool     failstop_seen = false;

  void sample(Harness &h) {
    const RecoveryProbe &p = h.probe();
    const CoreOut &o0 = p.core_out[0];
    const CoreIn  &i0 = p.core_in[0];
    if (!failstop_seen && h.failstop()) {
      failstop_seen  = true;
      failstop_cycle = p.cycle;
    }
    if (o0.save_valid && i0.save_ready) {
      if (capture.size() >= STATE_WORDS) capture.clear();
      capture.push_back(o0.save_data);
    }
    if (!i0.save_req && !o0.save_valid && capture.size() < STATE_WORDS) capture.clear();
    if (h.commits() != commits) {
      commits    = h.commits();
      checkpoint = capture;
      capture.clear();
    }
    for (int c = 0; c < 2; ++c) {
      const CoreIn &in = p.core_in[c];
      if (!in.rst_n) index[c] = 0;
      if (!(in.rest_valid && p.core_out[c].rest_ready) || checkpoint.empty()) continue;
      words[c]++;
      if (index[c] >= checkpoint.size() || in.rest_data != checkpoint[index[c]]) {
        wrong_cycles.push_back(p.cycle);
        wrong_text.push_back("core " + std::to_string(c) + " restore word " + std::to_string(index[c]));
      }
      index[c]++;
      if (in.rest_last) {
        index[c] = 0;
        restores[c]++;
      }
    }
  }

  // Every wrong word must be followed by fail-stop within the window
  bool all_flagged() const {
    for (uint64_t cycle : wrong_cycles)
      if (!failstop_seen || failstop_cycle > cycle + FLAG_WINDOW) return false;
    return true;
  }
};

// ----------------------------------------------------------------------------
// Fault run
// ----------------------------------------------------------------------------
// A stuck data bit on one checkpoint path, or a flip in the active buffer,
// then a recovery that restores the checkpoint. A fault on a capture path
// must raise CKPT_CAP and roll the close back, and any other must be
// reported as CKPT_CE or CKPT_UE. A core may take a wrong word only if
// fail-stop follows at once.
void ckpt_fault_run(const Options &o, int argc, char **argv, Failures &failures, int point) {
  ProgramConfig program = ckpt_workload(o);
  Expected expected     = ckpt_reference(program, failures);
  Harness h(o, program, ckpt_system(o), argc, argv);
  RestoreTracker tracker;
  h.set_observer([&] { tracker.sample(h); });
  power_up(h);

  int      bit  = int(o.seed * 7 % 64);
  uint64_t mask = 1ull << bit;
  int      trigger = output_field_bit("axi.ar[20]");
  if (trigger < 0) h.fail("no output field axi.ar[20]");

  bool ok = !h.failed() && h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; },
                                       4000, "start-up with the fence open");
  if (ok) {
    h.run(1000 + o.seed * 97 % 1000);

    // Capture under the fault. The two check-bit sets differ, so the close
    // must not commit and the recovery rolls back to the older buffer.
    if (point == POINT_CAPTURE_DATA || point == POINT_CAPTURE_COPY) {
      ok = h.run_until([&] { return !h.core(0).out().save_valid; }, 4000, "the end of a save stream") &&
           h.run_until([&] { return h.core(0).out().save_valid; }, 30000, "a checkpoint capture");
      uint64_t before = h.commits();
      bool     discarded = false;
      if (ok) ok = set_force(h, point, mask, true);
      if (ok) h.release().mismatch(h.now());
      if (ok)
        ok = h.run_until([&] {
          discarded |= h.probe().discard;
          return discarded || h.commits() > before || h.failstop();
        }, 4000, "the end of the close");
      set_force(h, point, mask, false);
      if (ok && h.commits() > before) h.fail("the close with a capture fault was committed");
      if (ok && !discarded && !h.failstop()) h.fail("the capture fault started no rollback");
      if (ok) ok = h.run_until([&] { return (h.fence_open() && !h.in_selftest()) || h.failstop(); }, 6000,
                               "the resume after the rollback");
    }

    // A committed checkpoint, then the flip in its buffer
    if (ok && (point == BUFFER_SINGLE || point == BUFFER_DOUBLE)) {
      uint64_t before = h.commits();
      ok = h.run_until([&] { return h.commits() > before; }, 30000, "a commit") &&
           h.run_until([&] { return h.fence_open() && !h.in_selftest(); }, 4000, "the resume");
      int word = int(o.seed * 29 % STATE_WORDS);
      if (ok) ok = flip_buffer(h, word, mask, point == BUFFER_DOUBLE ? 1u << (o.seed % 8) : 0);
      if (ok && point == BUFFER_DOUBLE) h.release().mismatch(h.now());
    }

    // Recovery from a core 1 transient, and the restore
    if (ok) {
      uint64_t restores = tracker.restores[1];
      h.run_until([&] { return !h.in_selftest(); }, 200, "the end of a self-test window");
      h.flip_output(1, trigger, h.now() + 1);
      if (point == POINT_RESTORE) {
        ok = set_force(h, point, mask, true);
        h.release().mismatch(h.now());
      }
      if (ok)
        ok = h.run_until([&] { return tracker.restores[1] > restores || h.failstop(); }, 6000,
                         "the restore of both cores");
      if (point == POINT_RESTORE) set_force(h, point, mask, false);
    }
    if (ok) h.run(3000);
  }

  uint64_t status  = h.fault_status();
  bool     ce      = status >> SRC_CKPT_CE & 1;
  bool     ue      = status >> SRC_CKPT_UE & 1;
  bool     capture = point == POINT_CAPTURE_DATA || point == POINT_CAPTURE_COPY;
  bool     cap     = status >> SRC_CKPT_CAP & 1;
  std::printf("checkpoint fault at point %d bit %d: CKPT_CE %d, CKPT_UE %d, fail-stop %d, words taken %llu and "
              "%llu, wrong words %zu\n",
              point, bit, int(ce), int(ue), int(h.failstop()), (unsigned long long)tracker.words[0],
              (unsigned long long)tracker.words[1], tracker.wrong_cycles.size());
  if (ok) {
    if (capture && !cap) h.fail("the capture fault did not raise CKPT_CAP");
    if (!capture && !ce && !ue) h.fail("the checkpoint fault raised neither CKPT_CE nor CKPT_UE");
    if (tracker.words[0] == 0 || tracker.words[1] == 0) h.fail("no restore word reached both cores");
    if (!tracker.all_flagged()) {
      for (const auto &text : tracker.wrong_text) h.fail(text + " is wrong and was not followed by fail-stop");
    } else if (!tracker.wrong_cycles.empty() && !ue) {
      h.fail("wrong restore words ended in fail-stop without CKPT_UE");
    }
    if (h.failstop() && !ue) h.fail("fail-stop without CKPT_UE");
    if (!h.failstop()) {
      if (!capture && !ce) h.fail("the corrected fault did not raise CKPT_CE");
      h.finish(expected, false);
    }
  }
  h.check_no_corruption();

  // The harness checks core 0's restore words alone and cannot tell a word
  // that fail-stop follows, so its finding is left to the tracker then.
  bool flagged = !tracker.wrong_cycles.empty() && tracker.all_flagged() && ue;
  for (const auto &f : h.failures()) {
    if (flagged && f.find("restore word") != std::string::npos && f.find("differs") != std::string::npos)
      continue;
    failures.push_back(f);
  }
}

void test_capture_data(const Options &o, int argc, char **argv, Failures &failures) {
  ckpt_fault_run(o, argc, argv, failures, POINT_CAPTURE_DATA);
}

void test_capture_copy(const Options &o, int argc, char **argv, Failures &failures) {
  ckpt_fault_run(o, argc, argv, failures, POINT_CAPTURE_COPY);
}

void test_restore_shared(const Options &o, int argc, char **argv, Failures &failures) {
  ckpt_fault_run(o, argc, argv, failures, POINT_RESTORE);
}

void test_buffer_single(const Options &o, int argc, char **argv, Failures &failures) {
  ckpt_fault_run(o, argc, argv, failures, BUFFER_SINGLE);
}

void test_buffer_double(const Options &o, int argc, char **argv, Failures &failures) {
  ckpt_fault_run(o, argc, argv, failures, BUFFER_DOUBLE);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct CkptRegistrar {
  CkptRegistrar() {
    test_registry()["ckpt_capture_data"]   = test_capture_data;
    test_registry()["ckpt_capture_copy"]   = test_capture_copy;
    test_registry()["ckpt_restore_shared"] = test_restore_shared;
    test_registry()["ckpt_buffer_single"]  = test_buffer_single;
    test_registry()["ckpt_buffer_double"]  = test_buffer_double;
  }
} ckpt_registrar;

}  // namespace
