// ============================================================================
// tests_cop.cpp  Coprocessor port tests
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig cop_program(const Options &o, uint32_t cop_pm = 120) {
  ProgramConfig p;
  p.seed          = o.seed;
  p.ops           = o.cycles ? uint32_t(o.cycles) : 3000;
  p.cop_pm        = cop_pm;
  p.ready_drop_pm = uint32_t(o.core_backpressure * 1000 + 0.5);
  return p;
}

CopConfig cop_config(const Options &o, bool out_of_order = true, int max_latency = 12) {
  CopConfig c;
  c.seed         = o.seed;
  c.max_latency  = max_latency;
  c.out_of_order = out_of_order;
  c.ready_chance = 1.0 - o.backpressure;
  c.valid_chance = 1.0 - o.backpressure / 2;
  return c;
}

RigConfig ideal_rig(const ProgramConfig &program) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  r.cop.max_latency       = 1;
  return r;
}

Expected ideal_run(const ProgramConfig &program, Failures &failures) {
  DirectRig rig(ideal_rig(program));
  std::string error = rig.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  return rig.expected();
}

// Results that came back in another order than their requests went out
size_t reordered(const CopModel &cop) {
  size_t count = 0;
  const auto &record = cop.record();
  const auto &back   = cop.returned();
  size_t      next   = 0;
  for (const auto &r : back) {
    while (next < record.size() && cop_function(record[next].request) != r) {
      next++;
      count++;
    }
    if (next < record.size()) next++;
  }
  return count;
}

// ----------------------------------------------------------------------------
// Models alone
// ----------------------------------------------------------------------------
// The program's images do not depend on when or in which order results
// come back, nor on halts with save and restore, and a program without
// coprocessor operations is the program of every other test.
void test_cop_model(const Options &o, int, char **, Failures &failures) {
  {
    DirectRig rig(ideal_rig(cop_program(o, 0)));
    std::string error = rig.run();
    if (!error.empty()) failures.push_back("program without coprocessor operations: " + error);
    if (rig.core().cop_issued()) failures.push_back("a program without coprocessor operations made a request");
  }

  ProgramConfig p = cop_program(o, 150);
  Expected ideal  = ideal_run(p, failures);
  for (int variant = 0; variant < 3; ++variant) {
    RigConfig r              = ideal_rig(p);
    r.program.backpressure   = true;
    r.system.seed            = o.seed + uint64_t(variant);
    r.system.ready_chance    = 0.7;
    r.cop.seed               = o.seed * 7 + uint64_t(variant);
    r.cop.max_latency        = 4 + 30 * variant;
    r.cop.out_of_order       = variant > 0;
    r.cop.ready_chance       = 0.6;
    r.cop.valid_chance       = 0.7;
    r.tcm_ready_chance       = 0.8;
    r.halt_period            = 1500;
    DirectRig rig(r);
    std::string error = rig.run();
    if (!error.empty()) failures.push_back("variant " + std::to_string(variant) + ": " + error);
    Expected got = rig.expected();
    if (got.tcm != ideal.tcm) failures.push_back("variant " + std::to_string(variant) + ": TCM image differs");
    if (!got.memory.differences(ideal.memory).empty())
      failures.push_back("variant " + std::to_string(variant) + ": memory image differs");
    if (got.loads != ideal.loads) failures.push_back("variant " + std::to_string(variant) + ": loads differ");
    if (rig.halts() < 2) failures.push_back("variant " + std::to_string(variant) + ": fewer than 2 halts");
    std::printf("variant %d: %llu coprocessor requests, %llu halts\n", variant,
                (unsigned long long)rig.core().cop_issued(), (unsigned long long)rig.halts());
    if (rig.core().cop_issued() < p.ops / 20) failures.push_back("too few coprocessor requests");
  }

  // Every result word reaches the images
  {
    int unchanged = 0;
    for (int tag = 0; tag < COP_TAGS; ++tag) {
      RigConfig r  = ideal_rig(p);
      r.flip_cycle = 3000 + 37 * uint64_t(tag);
      r.flip_word  = CoreModel::COP_RESULT + tag;
      r.flip_bit   = 9 + tag;
      DirectRig rig(r);
      rig.run();
      Expected got = rig.expected();
      if (got.tcm == ideal.tcm && got.memory.differences(ideal.memory).empty() && got.loads == ideal.loads)
        unchanged++;
    }
    std::printf("result words flipped: %d of %d left the run unchanged\n", unchanged, COP_TAGS);
    if (unchanged > 2) failures.push_back(std::to_string(unchanged) + " flipped result words never reach the images");
  }

  // Checker on made-up traffic
  CopRequest req;
  req.op    = COP_ADD;
  req.tag   = 3;
  req.src_a = 5;
  req.src_b = 7;
  CopResult answer = cop_function(req);
  {
    CopChecker good;
    good.core_request(1, req, 10);
    good.core_issue(1, req, 10);
    good.cop_request(1, req, 11);
    good.cop_result(1, answer, 15);
    good.core_result(1, answer, 16);
    good.final_check(30);
    if (!good.errors().empty()) failures.push_back("checker: " + good.errors().front());
  }
  {
    CopChecker early;
    early.core_request(0, req, 10);
    early.cop_request(0, req, 10);
    if (early.errors().empty()) failures.push_back("checker let a request through in the cycle of its handshake");
  }
  {
    CopChecker differ;
    CopRequest other = req;
    other.src_b ^= 4;
    differ.core_request(0, req, 10);
    differ.cop_request(0, other, 12);
    if (differ.errors().empty()) failures.push_back("checker let a changed request through");
  }
  {
    CopChecker lost;
    lost.core_request(2, req, 10);
    lost.final_check(30);
    if (lost.errors().empty()) failures.push_back("checker missed a request that never reached its coprocessor");
  }
  {
    CopChecker wrong;
    CopResult  bad = answer;
    bad.data ^= 1;
    wrong.core_issue(1, req, 10);
    wrong.cop_result(1, bad, 14);
    wrong.core_result(1, bad, 15);
    if (wrong.errors().empty()) failures.push_back("checker took a wrong result");
  }
  {
    CopChecker stray;
    stray.core_issue(0, req, 10);
    stray.core_result(0, answer, 15);
    if (stray.errors().empty()) failures.push_back("checker took a result that the coprocessor never returned");
  }
  {
    CopChecker reset;
    reset.core_request(0, req, 10);
    reset.core_issue(0, req, 10);
    reset.core_reset(0);
    reset.final_check(30);
    if (!reset.errors().empty() || reset.lost() != 1) failures.push_back("checker kept a request across a reset");
  }
}

// ----------------------------------------------------------------------------
// Harness runs
// ----------------------------------------------------------------------------
uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

bool wait_running(Harness &h) {
  bool three = h.core_count() == 3;
  return h.run_until([&] {
    return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0 && (!three || h.core(2).pc() > 0);
  }, 4000, "start-up with the fence open");
}

void print_traffic(Harness &h) {
  std::printf("coprocessor: %llu requests and %llu results passed, %llu lost in resets, %zu results reordered by "
              "coprocessor 0\n",
              (unsigned long long)h.cop_checker().requests(), (unsigned long long)h.cop_checker().results(),
              (unsigned long long)h.cop_checker().lost(), reordered(h.cop(0)));
}

// Request bit: src_a, src_b, tag, operation code, then the valid
std::string flip_request(CoreOut &out, int bit) {
  if (bit < 64) {
    out.cop.src_a ^= 1ull << bit;
    return "cop.src_a[" + std::to_string(bit) + "]";
  }
  if ((bit -= 64) < 64) {
    out.cop.src_b ^= 1ull << bit;
    return "cop.src_b[" + std::to_string(bit) + "]";
  }
  if ((bit -= 64) < 3) {
    out.cop.tag ^= uint8_t(1u << bit);
    return "cop.tag[" + std::to_string(bit) + "]";
  }
  if ((bit -= 3) < 8) {
    out.cop.op ^= uint8_t(1u << bit);
    return "cop.op[" + std::to_string(bit) + "]";
  }
  out.cop_valid = !out.cop_valid;
  return "cop.valid";
}
constexpr int REQUEST_BITS = 140;

int output_bit(const std::string &name) {
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == name) return bit;
  }
  return 0;
}

// Admission of the fence stops within the bound after a flip measured by
// the harness.
void check_fence(Harness &h, int bound) {
  if (h.fence().injections.empty()) return;
  const Injection &inj = h.fence().injections.back();
  std::printf("fence: admission stopped %lld cycles after the flip of %s, target %d\n", (long long)inj.admit_latency,
              inj.field.c_str(), bound);
  if (inj.admit_latency < 0 || inj.admit_latency > bound)
    h.fail("flip of " + inj.field + " fenced after " + std::to_string(inj.admit_latency) + " cycles, target " +
           std::to_string(bound));
}

// ----------------------------------------------------------------------------
// Fault-free runs
// ----------------------------------------------------------------------------
// Lock mode with backpressure on both sides and results out of order
void test_cop_lock(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 150);
  p.backpressure  = o.backpressure > 0;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  h.configure_cop(cop_config(o, true, 16));
  power_up(h);
  if (wait_running(h)) {
    h.finish(expected, true);
    print_traffic(h);
    if (h.cop_checker().requests() < p.ops / 20) h.fail("fewer coprocessor requests passed than the program makes");
    if (reordered(h.cop(0)) == 0) h.fail("no result came back out of order");
    if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of a clean run");
  }
  adopt(h, failures);
}

// Split mode: each core with its own coprocessor, then back to lock mode
void test_cop_split(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 150);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 4000;
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  h.configure_cop(cop_config(o, true, 16));
  power_up(h);
  if (wait_running(h)) {
    h.run(800);
    std::array<size_t, 2> made{0, 0};
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    if (h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) {
      h.set_split(true);
      for (int c = 0; c < 2; ++c) made[size_t(c)] = h.cop_issued(c).size();
      h.run_until([&] { return (h.core(0).finished() && h.core(1).finished()) || h.failstop(); },
                  40 * expected.cycles + 100000, "the end of the program on both cores");
      h.run(300);
      for (int c = 0; c < 2; ++c) {
        size_t count = h.cop_issued(c).size() - made[size_t(c)];
        std::printf("split mode: core %d made %zu coprocessor requests\n", c, count);
        if (count < 20) h.fail("core " + std::to_string(c) + " made fewer than 20 requests in split mode");
        for (const auto &l : h.core(c).loads()) {
          auto it = expected.loads.find(l.pc);
          if (it == expected.loads.end() || it->second != l.value) {
            h.fail("core " + std::to_string(c) + " load at pc " + std::to_string(l.pc) + " differs in split mode");
            break;
          }
        }
      }
      if (!h.space().memory.differences(expected.memory).empty()) h.fail("port 0 memory differs after split mode");
      if (!h.split_space().memory.differences(expected.memory).empty())
        h.fail("port 1 memory differs after split mode");
      if (h.failstop()) h.fail("fail-stop in split mode");
      if (uint64_t status = h.fault_status()) h.fail("fault status " + std::to_string(status) + " in split mode");
      h.cop_checker().final_check(h.now());
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Transients
// ----------------------------------------------------------------------------
// One bit flipped in a request of one core, in a result of one core's
// coprocessor, or with --filter wire in a result after the block on its way
// to one core. The first two are compared and must close the fence within
// S + 3 cycles. Every case must end in one recovery and the images of a run
// without the fault.
void cop_transient(const Options &o, int argc, char **argv, Failures &failures, bool result) {
  ProgramConfig p = cop_program(o, 150);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 5000;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  h.configure_cop(cop_config(o, true, 16));
  Random random(o.seed * 31 + 5);
  bool wire  = result && o.filter == "wire";
  int  core  = o.source >= 0 ? o.source % 2 : int(random.below(2));
  int  bit   = int(random.below(result ? 65 : REQUEST_BITS));
  bool armed = false, done = false;
  uint64_t flipped = 0;
  if (wire) {
    h.set_input_hook([&](int c, CoreIn &in) {
      if (!armed || c != core || !in.cop_rvalid || !h.core(c).out().cop_rready) return;
      if (bit < 64)
        in.cop_result.data ^= 1ull << bit;
      else
        in.cop_result.err = !in.cop_result.err;
      h.release().mismatch(h.now());
      std::printf("result flipped in bit %d on its way to core %d at cycle %llu\n", bit, core,
                  (unsigned long long)h.now());
      armed   = false;
      done    = true;
      flipped = h.now();
    });
  } else if (!result) {
    h.set_output_hook([&](int c, CoreOut &out) {
      if (!armed || c != core || !out.cop_valid || h.in_selftest()) return;
      std::string field = flip_request(out, bit);
      h.measure_flip(c, h.now(), field);
      std::printf("request of core %d flipped in %s at cycle %llu\n", c, field.c_str(), (unsigned long long)h.now());
      armed   = false;
      done    = true;
      flipped = h.now();
    });
  }
  power_up(h, [&] {
    if (wire) h.apb_write(reg::EPOCH_TIMER, 2000);
  });
  if (wait_running(h)) {
    h.run(1000 + random.below(1500));
    if (result && !wire) {
      // The corrupted result is the next one that the coprocessor presents.
      h.run_until([&] { return !h.in_selftest() && h.cop(core).owed() > 0; }, 2000, "a result owed");
      h.cop_checker().expect_wrong_results(true);
      h.cop(core).corrupt_next_result(bit);
      h.run_until([&] { return !h.cop(core).corrupt_pending() && h.cop(core).out().rvalid; }, 2000,
                  "the corrupted result");
      CopResult bad = h.cop(core).out().result;
      std::printf("coprocessor %d presents its result with bit %d flipped from cycle %llu\n", core, bit,
                  (unsigned long long)h.now());
      // The first mismatching output is the corrupted result as the block
      // presents it to the core, which samples it in the cycle before now.
      h.run_until([&] { return h.core_in(core).cop_rvalid && h.core_in(core).cop_result == bad; }, 2000,
                  "the corrupted result at the core");
      flipped = h.now() - 1;
      h.measure_flip(core, flipped, "coprocessor result bit " + std::to_string(bit));
      std::printf("core %d is presented the corrupted result in cycle %llu\n", core, (unsigned long long)flipped);
      done = true;
    } else {
      // A flipped request still reaches the core's own coprocessor, so its
      // result need not answer the request that the core model made.
      h.cop_checker().expect_wrong_results(true);
      armed = true;
      h.run_until([&] { return done; }, 4000, "a coprocessor handshake to flip");
    }
    h.run_until([&] { return read_reg(h, reg::RECOVERY_COUNT) != 0 || h.failstop(); }, wire ? 12000 : 400,
                "a recovery from the flip");
    std::printf("recovery seen %llu cycles after the flip\n", (unsigned long long)(h.now() - flipped));
    if (!wire) check_fence(h, o.skew + 3);
    h.run(2000);
    if (h.failstop()) {
      h.fail("fail-stop after one transient, a recovery was expected");
    } else {
      uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
      if (recoveries != 1) h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected 1");
      h.finish(expected, false);
      print_traffic(h);
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

void test_cop_req_flip(const Options &o, int argc, char **argv, Failures &failures) {
  cop_transient(o, argc, argv, failures, false);
}

void test_cop_result_flip(const Options &o, int argc, char **argv, Failures &failures) {
  cop_transient(o, argc, argv, failures, true);
}

// ----------------------------------------------------------------------------
// Recovery with results owed
// ----------------------------------------------------------------------------
// A recovery starts while the coprocessors owe results. Each coprocessor is
// reset with its core, the operations in flight are lost, none reaches a
// restored core, DRAIN is not raised, and the images are those of a run
// without the fault. With silent set, one coprocessor stops answering until
// its reset, which the other's results show as a mismatch.
void cop_owed_run(const Options &o, int argc, char **argv, Failures &failures, bool silent) {
  ProgramConfig p = cop_program(o, 200);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 4000;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  h.configure_cop(cop_config(o, true, silent ? 24 : 200));
  uint64_t discard = 0, release = 0;
  bool     in_recovery = false, held = false, cop_held = false, watching = false;
  size_t   owed_at_discard = 0;
  int      quiet = int(o.seed % 2);
  h.set_observer([&] {
    if (!watching) return;
    if (h.probe().discard && !in_recovery) {
      in_recovery     = true;
      held            = false;
      cop_held        = false;
      discard         = h.now();
      owed_at_discard = h.cop(0).owed() + h.cop(1).owed();
    }
    if (in_recovery && !h.core_in(0).rst_n) held = true;
    if (in_recovery && h.cop_reset(0) && h.cop_reset(1)) cop_held = true;
    if (in_recovery && held && h.core_in(0).rst_n) {
      in_recovery = false;
      release     = h.now();
    }
  });
  power_up(h);
  if (wait_running(h)) {
    Random random(o.seed * 17 + 3);
    h.run(800 + random.below(800));
    h.run_until([&] { return h.cop(0).owed() >= 2 && h.cop(1).owed() >= 2 && !h.in_selftest(); }, 4000,
                "results owed by both coprocessors");
    uint64_t lost_before = h.cop_checker().lost();
    watching             = true;
    if (silent) {
      h.cop(quiet).set_silent(true);
      std::printf("coprocessor %d silent from cycle %llu\n", quiet, (unsigned long long)h.now());
    } else {
      h.flip_output(1, output_bit("axi.ar[20]"), h.now() + 1);
    }
    h.run_until([&] { return discard != 0; }, silent ? 400 : 200, "the recovery start");
    std::printf("recovery started at cycle %llu with %zu results owed\n", (unsigned long long)discard,
                owed_at_discard);
    if (owed_at_discard == 0) h.fail("no result was owed when the recovery started");
    h.run_until([&] { return release != 0; }, 6000, "the release of the cores after the recovery");
    std::printf("cores released %llu cycles after the recovery start, %llu operations lost\n",
                (unsigned long long)(release - discard), (unsigned long long)(h.cop_checker().lost() - lost_before));
    if (!cop_held) h.fail("the coprocessors were not reset with their cores in the recovery");
    h.run(1000);
    uint64_t status = h.fault_status();
    if (status >> SRC_DRAIN & 1) h.fail("DRAIN raised in a recovery with coprocessor results owed");
    if (h.failstop()) {
      h.fail("fail-stop after one recovery");
    } else {
      uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
      if (recoveries != 1) h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + ", expected 1");
      h.finish(expected, false);
      print_traffic(h);
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

void test_cop_owed(const Options &o, int argc, char **argv, Failures &failures) {
  cop_owed_run(o, argc, argv, failures, false);
}

void test_cop_silent(const Options &o, int argc, char **argv, Failures &failures) {
  cop_owed_run(o, argc, argv, failures, true);
}

// ----------------------------------------------------------------------------
// Halt with a request presented
// ----------------------------------------------------------------------------
// Epoch closes are requested until core 0 has halted three times with a
// request that still waits for its handshake. That request must stay
// presented unchanged and be taken after the resume.
void test_cop_halt(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 350);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 5000;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  h.configure_cop(cop_config(o, true, 24));
  bool       halt_before = false, waiting = false, halted_with = false, resumed = false;
  CopRequest held;
  int        seen = 0;
  h.set_observer([&] {
    const CoreIn  &in  = h.core_in(0);
    const CoreOut &out = h.core_driven(0);
    if (in.halt_req && !halt_before && out.cop_valid && !in.cop_ready) {
      waiting     = true;
      halted_with = false;
      resumed     = false;
      held        = out.cop;
    }
    halt_before = in.halt_req;
    if (!waiting) return;
    if (!in.rst_n) {
      waiting = false;
      return;
    }
    if (!out.cop_valid || out.cop != held) {
      h.fail("the request presented at the halt request changed before its handshake");
      waiting = false;
      return;
    }
    if (h.core(0).halted()) halted_with = true;
    if (in.resume) resumed = true;
    if (in.cop_ready) {
      if (!resumed) h.fail("the request presented at the halt request was taken before the resume");
      if (halted_with) seen++;
      waiting = false;
    }
  });
  power_up(h);
  if (wait_running(h)) {
    Random random(o.seed * 29 + 1);
    for (int k = 0; k < 40 && seen < 3 && !h.failed(); ++k) {
      h.run(150 + random.below(300));
      // The program fills the TCM first, which waits for the TCM initialization.
      for (int wait = 0; wait < 4000 && !h.core_driven(0).cop_valid; ++wait) h.run(1);
      h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    }
    std::printf("core 0 halted %d times with a request waiting for its handshake\n", seen);
    if (seen == 0) h.fail("core 0 never halted with a request waiting for its handshake");
    h.finish(expected, true);
    print_traffic(h);
  }
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Fail-stop with a request presented
// ----------------------------------------------------------------------------
// Fail-stop resets each coprocessor with its core. The request presented to
// coprocessor 0 goes with that reset, and nothing is presented afterwards
// on either side.
void test_cop_failstop(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 250);
  Harness h(o, p, default_system(o), argc, argv);
  CopConfig c = cop_config(o, true, 40);
  c.ready_chance = 0.08;
  h.configure_cop(c);
  power_up(h);
  if (wait_running(h)) {
    h.run(600);
    h.run_until([&] { return h.cop_port(0).valid && !h.cop(0).out().ready; }, 4000,
                "a request waiting at coprocessor 0");
    h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_PORT_CHK);
    if (h.run_until([&] { return h.failstop(); }, 100, "fail-stop")) {
      bool     presented = h.cop_port(0).valid;
      size_t   at        = h.cop(0).record().size();
      uint64_t start     = h.now();
      h.run_until([&] { return h.cop_reset(0) && h.cop_reset(1); }, 40, "the coprocessor resets in fail-stop");
      std::printf("fail-stop: request %s at its start, coprocessors reset %llu cycles later\n",
                  presented ? "presented" : "not presented", (unsigned long long)(h.now() - start));
      if (!presented) h.fail("no request was presented to coprocessor 0 when fail-stop began");
      bool quiet = true;
      for (int k = 0; k < 1500; ++k) {
        h.run(1);
        for (int n = 0; n < h.core_count(); ++n)
          if (h.cop_port(n).valid || !h.cop_reset(n) || h.core_in(n).cop_rvalid || h.core_in(n).cop_ready)
            quiet = false;
      }
      if (!quiet) h.fail("a coprocessor port left reset or presented a transfer in fail-stop");
      if (h.cop(0).record().size() > at + 1)
        h.fail(std::to_string(h.cop(0).record().size() - at) + " requests taken by coprocessor 0 in fail-stop");
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Mode changes with results owed
// ----------------------------------------------------------------------------
void test_cop_mode(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 200);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 5000;
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  h.configure_cop(cop_config(o, true, 150));
  power_up(h);
  if (wait_running(h)) {
    h.run(700);
    h.run_until([&] { return h.cop(0).owed() >= 2; }, 3000, "results owed before the split request");
    std::printf("split requested with %zu results owed\n", h.cop(0).owed());
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    if (h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) {
      h.set_split(true);
      h.run(1200);
      h.run_until([&] { return h.cop(0).owed() && h.cop(1).owed(); }, 3000, "results owed on both sides");
      std::printf("lock entry requested with %zu and %zu results owed\n", h.cop(0).owed(), h.cop(1).owed());
      uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
      h.apb_write(reg::CTRL, ctrl);
      if (h.run_until([&] { return h.core(1).in_reset(); }, 20000, "the lock-entry reset")) {
        if (h.core(0).cop_outstanding() || h.core(1).cop_outstanding())
          h.fail("lock entry reset a core that was still owed coprocessor results");
        h.set_split(false);
        if (h.run_until([&] { return !h.core(0).in_reset() && !h.core(0).halted() && h.fence_open() &&
                                     !(read_reg(h, reg::STATUS) & reg::STATUS_MODE); },
                        20000, "lock mode with the fence open"))
          h.finish(expected, true);
        print_traffic(h);
      }
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Core-domain reset in mid-traffic
// ----------------------------------------------------------------------------
// Both cores present a request in the first cycles after the reset. It must
// get no ready and reach no coprocessor while the cores are held in reset.
void test_cop_reset(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 200);
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  h.configure_cop(cop_config(o, true, 60));
  power_up(h);
  if (wait_running(h)) {
    Random random(o.seed * 41 + 9);
    h.run(600 + random.below(1000));
    h.run_until([&] { return h.cop(0).owed() >= 2 && h.cop_port(0).valid; }, 4000,
                "results owed and a request at coprocessor 0");
    std::printf("core-domain reset at cycle %llu with %zu results owed\n", (unsigned long long)h.now(),
                h.cop(0).owed());
    h.set_core_reset(true);
    h.run(20);
    h.reset_system_space();
    CopRequest early;
    early.op    = COP_MUL;
    early.tag   = 5;
    early.src_a = 0x1234;
    early.src_b = 0x5678;
    uint64_t from = h.now();
    h.set_output_hook([&](int c, CoreOut &out) {
      if (c < 2 && h.now() < from + 4) {
        out.cop_valid = true;
        out.cop       = early;
      }
    });
    h.set_core_reset(false);
    h.regs().reset();
    h.release().reset();
    h.clear_checkpoint();
    for (int k = 0; k < 24; ++k) {
      h.run(1);
      if (h.core_in(0).cop_ready || h.core_in(1).cop_ready)
        h.fail("a core got a coprocessor ready " + std::to_string(k) + " cycles after the reset");
      if (h.cop_port(0).valid || h.cop_port(1).valid)
        h.fail("a coprocessor was presented a request " + std::to_string(k) + " cycles after the reset");
    }
    h.set_output_hook({});
    if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
    if (wait_running(h)) {
      h.finish(expected, true);
      print_traffic(h);
    }
  }
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Three cores
// ----------------------------------------------------------------------------
// One core's request flipped is a minority: forward recovery, fence open.
// Two cores flipped in different bits leave no majority: fence, rollback.
void cop3_run(const Options &o, int argc, char **argv, Failures &failures, int flips) {
  ProgramConfig p = cop_program(o, 150);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 4000;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, default_system(o), argc, argv);
  h.configure_cop(cop_config(o, true, 16));
  Random random(o.seed * 23 + 11);
  int  first = int(random.below(3)), second = (first + 1 + int(random.below(2))) % 3;
  int  bit   = int(random.below(REQUEST_BITS - 1));
  int  other = (bit + 1 + int(random.below(REQUEST_BITS - 2))) % (REQUEST_BITS - 1);
  bool armed = false, done = false, fire = false;
  h.set_output_hook([&](int c, CoreOut &out) {
    if (c == 0) fire = armed && !h.in_selftest() && out.cop_valid;
    if (!fire) return;
    if (c == first) {
      std::string field = flip_request(out, bit);
      h.measure_flip(c, h.now(), field);
      std::printf("request of core %d flipped in %s at cycle %llu\n", c, field.c_str(), (unsigned long long)h.now());
    }
    if (flips == 2 && c == second) {
      std::string field = flip_request(out, other);
      std::printf("request of core %d flipped in %s at cycle %llu\n", c, field.c_str(), (unsigned long long)h.now());
    }
    if (c == h.core_count() - 1) {
      armed = false;
      done  = true;
    }
  });
  power_up(h);
  if (h.core_count() != 3) h.fail("the 3-core test runs on the 3-core harness");
  if (wait_running(h) && flips) {
    h.run(1000 + random.below(1000));
    // A flipped request still reaches the core's own coprocessor.
    h.cop_checker().expect_wrong_results(true);
    armed = true;
    h.run_until([&] { return done; }, 4000, "a coprocessor request to flip");
    uint64_t at = h.now();
    h.run(1500);
    uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT), resyncs = read_reg(h, reg::RESYNC_COUNT);
    std::printf("after the flip: RECOVERY_COUNT %u, RESYNC_COUNT %u\n", recoveries, resyncs);
    if (flips == 1) {
      if (resyncs != 1 || recoveries != 0)
        h.fail("one flipped request gave RESYNC_COUNT " + std::to_string(resyncs) + " and RECOVERY_COUNT " +
               std::to_string(recoveries) + ", expected a forward recovery alone");
      if (!h.pins_toggling(h.now() - at)) h.fail("the fail-safe pins stopped during the forward recovery");
    } else {
      if (recoveries != 1 || resyncs != 0)
        h.fail("two different flips gave RECOVERY_COUNT " + std::to_string(recoveries) + " and RESYNC_COUNT " +
               std::to_string(resyncs) + ", expected one rollback");
      check_fence(h, 3);
    }
  }
  if (h.failstop())
    h.fail("fail-stop");
  else if (!h.failed())
    h.finish(expected, flips == 0);
  print_traffic(h);
  h.check_no_corruption();
  adopt(h, failures);
}

void test_cop3_lock(const Options &o, int argc, char **argv, Failures &failures) {
  cop3_run(o, argc, argv, failures, 0);
}

void test_cop3_minority(const Options &o, int argc, char **argv, Failures &failures) {
  cop3_run(o, argc, argv, failures, 1);
}

void test_cop3_no_majority(const Options &o, int argc, char **argv, Failures &failures) {
  cop3_run(o, argc, argv, failures, 2);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct Registrar {
  Registrar() {
    auto &r               = test_registry();
    r["cop_model"]        = test_cop_model;
    r["cop_lock"]         = test_cop_lock;
    r["cop_split"]        = test_cop_split;
    r["cop_req_flip"]     = test_cop_req_flip;
    r["cop_result_flip"]  = test_cop_result_flip;
    r["cop_owed"]         = test_cop_owed;
    r["cop_silent"]       = test_cop_silent;
    r["cop_halt"]         = test_cop_halt;
    r["cop_failstop"]     = test_cop_failstop;
    r["cop_mode"]         = test_cop_mode;
    r["cop_reset"]        = test_cop_reset;
    r["cop3_lock"]        = test_cop3_lock;
    r["cop3_minority"]    = test_cop3_minority;
    r["cop3_no_majority"] = test_cop3_no_majority;
  }
} registrar;

}  // namespace
