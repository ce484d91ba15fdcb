// ============================================================================
// tests_cop.cpp  Coprocessor port tests
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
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

SubordinateConfig system_config(const Options &o) {
  SubordinateConfig s;
  s.seed         = o.seed;
  s.ready_chance = 1.0 - o.backpressure;
  s.valid_chance = 1.0 - o.backpressure / 2;
  return s;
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
  {
    CopChecker good;
    good.configure(2, 2);
    good.core_request(0, req, 10, false);
    good.core_request(1, req, 12, false);
    for (uint64_t c = 0; c < 20; ++c) good.admission(c, true);
    good.system_request(0, req, 15, false);
    good.core_issue(0, req, 10);
    good.port_result(0, cop_function(req), false);
    good.core_result(0, cop_function(req), 18, false);
    good.final_check(30);
    if (!good.errors().empty()) failures.push_back("checker: " + good.errors().front());
  }
  {
    CopChecker early;
    early.configure(2, 2);
    early.core_request(0, req, 10, false);
    early.core_request(1, req, 12, false);
    early.system_request(0, req, 14, false);
    if (early.errors().empty()) failures.push_back("checker let a request leave before its verdict");
  }
  {
    CopChecker differ;
    differ.configure(2, 1);
    CopRequest other = req;
    other.src_b ^= 4;
    differ.core_request(0, req, 10, false);
    differ.core_request(1, other, 11, false);
    for (uint64_t c = 0; c < 20; ++c) differ.admission(c, true);
    differ.system_request(0, req, 16, false);
    if (differ.errors().empty()) failures.push_back("checker let a differing request leave");
  }
  {
    CopChecker lost;
    lost.configure(2, 0);
    CopRequest second = req;
    second.tag        = 4;
    lost.core_request(0, req, 10, false);
    lost.core_request(1, req, 10, false);
    lost.core_request(0, second, 11, false);
    lost.core_request(1, second, 11, false);
    for (uint64_t c = 0; c < 20; ++c) lost.admission(c, true);
    lost.system_request(0, second, 16, false);
    lost.final_check(30);
    if (lost.errors().empty()) failures.push_back("checker missed an admitted request that never left");
  }
  {
    CopChecker wrong;
    wrong.configure(2, 0);
    wrong.core_issue(1, req, 10);
    CopResult bad = cop_function(req);
    bad.data ^= 1;
    wrong.core_result(1, bad, 20, false);
    if (wrong.errors().empty()) failures.push_back("checker took a wrong result");
  }
  {
    CopChecker three;
    three.configure(3, 0);
    CopRequest one = req, two = req;
    one.src_a ^= 1;
    two.src_a ^= 2;
    three.core_request(0, one, 10, false);
    three.core_request(1, two, 10, false);
    three.core_request(2, req, 10, false);
    for (uint64_t c = 0; c < 20; ++c) three.admission(c, true);
    three.system_request(0, req, 14, false);
    if (three.errors().empty()) failures.push_back("checker let a request with no majority leave");
  }
}

// ----------------------------------------------------------------------------
// Harness runs
// ----------------------------------------------------------------------------
uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

// A design without the ports fails the test instead of running it idle.
bool ports_present(Harness &h) {
  if (h.cop_present()) return true;
  h.fail("the design has no coprocessor ports, so the test cannot run");
  return false;
}

bool wait_running(Harness &h) {
  bool three = h.core_count() == 3;
  return h.run_until([&] {
    return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0 && (!three || h.core(2).pc() > 0);
  }, 4000, "start-up with the fence open");
}

// No core gets a request ready while its halt request is high or while it
// is in reset, in lock mode. More checks of the caller run after it.
void watch_readies(Harness &h, const std::function<void()> &more = {}) {
  auto reported = std::make_shared<bool>(false);
  h.set_observer([&h, reported, more] {
    for (int c = 0; c < h.core_count() && !*reported && !h.split(); ++c) {
      const CoreIn &in = h.core_in(c);
      if (in.cop_ready && (in.halt_req || !in.rst_n)) {
        h.fail("core " + std::to_string(c) + " got a coprocessor ready with " +
               (in.rst_n ? "its halt request high" : "its reset asserted"));
        *reported = true;
      }
    }
    if (more) more();
  });
}

void print_traffic(Harness &h) {
  std::printf("coprocessor: %llu requests left, %llu results checked, %llu dropped by a discard, "
              "%zu reordered on port 0\n",
              (unsigned long long)h.cop_checker().sent(), (unsigned long long)h.cop_checker().results(),
              (unsigned long long)h.cop_checker().dropped(), reordered(h.cop(0)));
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

// ----------------------------------------------------------------------------
// Fault-free runs
// ----------------------------------------------------------------------------
// Lock mode with backpressure on both sides and results out of order
void test_cop_lock(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 150);
  p.backpressure  = o.backpressure > 0;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, system_config(o), argc, argv);
  h.configure_cop(cop_config(o, true, 16));
  if (ports_present(h)) {
    watch_readies(h);
    power_up(h);
    if (wait_running(h)) {
      h.finish(expected, true);
      print_traffic(h);
      if (h.cop_checker().sent() < p.ops / 20) h.fail("fewer coprocessor requests left than the program makes");
      if (reordered(h.cop(0)) == 0) h.fail("no result came back out of order");
      if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of a clean run");
    }
  }
  adopt(h, failures);
}

// Split mode: each core on its own port, then back to lock mode
void test_cop_split(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 150);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 4000;
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, system_config(o), argc, argv);
  h.configure_cop(cop_config(o, true, 16));
  if (ports_present(h)) {
    watch_readies(h);
    power_up(h);
    if (wait_running(h)) {
      h.run(800);
      std::array<size_t, 2> made{0, 0}, taken{0, 0};
      h.expect_split_entry();
      h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
      if (h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) {
        h.set_split(true);
        for (int c = 0; c < 2; ++c) {
          made[size_t(c)]  = h.cop_issued(c).size();
          taken[size_t(c)] = h.cop(c).record().size();
        }
        h.run_until([&] { return (h.core(0).finished() && h.core(1).finished()) || h.failstop(); },
                    40 * expected.cycles + 100000, "the end of the program on both cores");
        h.run(300);
        for (int c = 0; c < 2; ++c) {
          const auto &issued = h.cop_issued(c);
          const auto &record = h.cop(c).record();
          size_t      count  = issued.size() - made[size_t(c)];
          std::printf("split mode: core %d made %zu coprocessor requests, port %d took %zu\n", c, count, c,
                      record.size() - taken[size_t(c)]);
          if (count < 20) h.fail("core " + std::to_string(c) + " made fewer than 20 requests in split mode");
          if (record.size() - taken[size_t(c)] != count)
            h.fail("port " + std::to_string(c) + " took " + std::to_string(record.size() - taken[size_t(c)]) +
                   " requests, core " + std::to_string(c) + " made " + std::to_string(count));
          for (size_t k = 0; k < count && k + taken[size_t(c)] < record.size(); ++k)
            if (record[taken[size_t(c)] + k].request != issued[made[size_t(c)] + k]) {
              h.fail("port " + std::to_string(c) + " took " + to_string(record[taken[size_t(c)] + k].request) +
                     " as request " + std::to_string(k) + ", core " + std::to_string(c) + " made " +
                     to_string(issued[made[size_t(c)] + k]));
              break;
            }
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
      }
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Transients
// ----------------------------------------------------------------------------
// One bit of one core's request flipped, or of a result given to one core.
// The fence must close within S + 3 cycles of a flipped request, the
// recovery must repeat the work, and the images must be those of a run
// without the fault.
void cop_transient(const Options &o, int argc, char **argv, Failures &failures, bool result) {
  ProgramConfig p = cop_program(o, 150);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 5000;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, system_config(o), argc, argv);
  h.configure_cop(cop_config(o, true, 16));
  Random random(o.seed * 31 + 5);
  int  core  = o.source >= 0 ? o.source % 2 : int(random.below(2));
  int  bit   = int(random.below(result ? 65 : REQUEST_BITS));
  bool armed = false, done = false;
  uint64_t flipped = 0;
  if (result) {
    h.set_input_hook([&](int c, CoreIn &in) {
      if (!armed || c != core || !in.cop_rvalid || !h.core(c).out().cop_rready) return;
      if (bit < 64)
        in.cop_result.data ^= 1ull << bit;
      else
        in.cop_result.err = !in.cop_result.err;
      h.release().mismatch(h.now());
      std::printf("result %s flipped in bit %d for core %d at cycle %llu\n", to_string(in.cop_result).c_str(), bit,
                  core, (unsigned long long)h.now());
      armed   = false;
      done    = true;
      flipped = h.now();
    });
  } else {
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
  if (ports_present(h)) {
    watch_readies(h);
    power_up(h, [&] {
      if (result) h.apb_write(reg::EPOCH_TIMER, 2000);
    });
    if (wait_running(h)) {
      h.run(1000 + random.below(1500));
      armed = true;
      h.run_until([&] { return done; }, 4000, "a coprocessor handshake to flip");
      h.run_until([&] { return read_reg(h, reg::RECOVERY_COUNT) != 0 || h.failstop(); }, result ? 12000 : 200,
                  "a recovery from the flip");
      if (!result && !h.fence().injections.empty()) {
        const Injection &inj = h.fence().injections.back();
        std::printf("fence: admission stopped %lld cycles after the flip, target %d\n", (long long)inj.admit_latency,
                    o.skew + 3);
        if (inj.admit_latency < 0 || inj.admit_latency > o.skew + 3)
          h.fail("flip of " + inj.field + " fenced after " + std::to_string(inj.admit_latency) +
                 " cycles, target " + std::to_string(o.skew + 3));
      }
      if (done && result) std::printf("recovery seen %llu cycles after the flip\n", (unsigned long long)(h.now() - flipped));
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
// A recovery starts while the coprocessor owes results. The drain must take
// them all before the cores leave reset, and none reaches a core. A silent
// coprocessor makes the drain time out, which raises DRAIN and fail-stop.
void cop_drain_run(const Options &o, int argc, char **argv, Failures &failures, bool silent) {
  ProgramConfig p = cop_program(o, 200);
  p.ops           = o.cycles ? uint32_t(o.cycles) : 4000;
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, system_config(o), argc, argv);
  h.configure_cop(cop_config(o, true, silent ? 16 : 300));
  uint64_t discard = 0, release = 0, drain_owed = 0;
  bool     in_recovery = false, held = false;
  size_t   owed_at_discard = 0;
  if (ports_present(h)) {
    watch_readies(h, [&] {
      if (h.probe().discard && !in_recovery) {
        in_recovery     = true;
        held            = false;
        discard         = h.now();
        owed_at_discard = h.cop(0).owed();
      }
      if (in_recovery && h.probe().drain && h.cop(0).owed()) drain_owed++;
      if (in_recovery && !h.core_in(0).rst_n) held = true;
      if (in_recovery && held && h.core_in(0).rst_n) {
        in_recovery = false;
        release     = h.now();
        if (h.cop(0).owed())
          h.fail("the cores left reset after a recovery with " + std::to_string(h.cop(0).owed()) +
                 " coprocessor results still owed");
      }
    });
    power_up(h);
    if (wait_running(h)) {
      Random random(o.seed * 17 + 3);
      h.run(800 + random.below(800));
      if (silent) h.cop(0).set_silent(true);
      h.run_until([&] { return h.cop(0).owed() >= 2 && !h.in_selftest(); }, 4000, "two coprocessor results owed");
      h.flip_output(1, output_bit("axi.ar[20]"), h.now() + 1);
      h.run_until([&] { return discard != 0; }, 200, "the recovery start");
      std::printf("recovery started at cycle %llu with %zu results owed\n", (unsigned long long)discard,
                  owed_at_discard);
      if (owed_at_discard == 0) h.fail("no result was owed when the recovery started");
      if (silent) {
        if (h.run_until([&] { return h.failstop(); }, 3000, "fail-stop from the drain timeout")) {
          uint64_t after = h.now() - discard;
          std::printf("fail-stop %llu cycles after the recovery start\n", (unsigned long long)after);
          if (after < 1024) h.fail("fail-stop " + std::to_string(after) + " cycles after the recovery start, before the 1,024-cycle drain timeout");
          h.run(50);
          uint64_t status = h.fault_status();
          if (!(status >> SRC_DRAIN & 1)) h.fail("fail-stop without DRAIN in the status");
          if (!h.nmi()) h.fail("o_nmi low after fail-stop");
          if (h.pins_toggling(8)) h.fail("fail-safe pins still toggle after fail-stop");
          h.run(500);
          if (h.system_cop(0).valid || h.system_cop(1).valid) h.fail("a coprocessor valid is presented in fail-stop");
        }
      } else {
        h.run_until([&] { return release != 0; }, 6000, "the release of the cores after the recovery");
        std::printf("cores released %llu cycles after the recovery start, %llu drain cycles with results owed\n",
                    (unsigned long long)(release - discard), (unsigned long long)drain_owed);
        if (drain_owed == 0) h.fail("the drain never waited for an owed coprocessor result");
        h.run(1000);
        uint64_t status = h.fault_status();
        if (status >> SRC_DRAIN & 1) h.fail("DRAIN raised although the coprocessor answered");
        if (h.failstop()) {
          h.fail("fail-stop after one recovery");
        } else {
          h.finish(expected, false);
          print_traffic(h);
        }
      }
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

void test_cop_drain(const Options &o, int argc, char **argv, Failures &failures) {
  cop_drain_run(o, argc, argv, failures, false);
}

void test_cop_silent(const Options &o, int argc, char **argv, Failures &failures) {
  cop_drain_run(o, argc, argv, failures, true);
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
  Harness h(o, p, system_config(o), argc, argv);
  h.configure_cop(cop_config(o, true, 24));
  bool       halt_before = false, waiting = false, halted_with = false, resumed = false;
  CopRequest held;
  int        seen = 0;
  if (ports_present(h)) {
    watch_readies(h, [&] {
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
        h.run_until([&] { return h.core_driven(0).cop_valid; }, 500, "a presented coprocessor request");
        h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
      }
      std::printf("core 0 halted %d times with a request waiting for its handshake\n", seen);
      if (seen == 0) h.fail("core 0 never halted with a request waiting for its handshake");
      h.finish(expected, true);
      print_traffic(h);
    }
  }
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Fail-stop with a request presented
// ----------------------------------------------------------------------------
// The request on system port 0 stays until its handshake, no further valid
// rises, and owed results are taken and dropped.
void test_cop_failstop(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 250);
  Harness h(o, p, system_config(o), argc, argv);
  CopConfig c = cop_config(o, true, 40);
  c.ready_chance = 0.08;
  h.configure_cop(c);
  if (ports_present(h)) {
    watch_readies(h);
    power_up(h);
    if (wait_running(h)) {
      h.run(600);
      h.run_until([&] { return h.system_cop(0).valid && !h.cop(0).out().ready; }, 4000,
                  "a request waiting on system port 0");
      size_t before = h.cop(0).record().size();
      h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_PORT_CHK);
      if (h.run_until([&] { return h.failstop(); }, 100, "fail-stop")) {
        bool presented = h.system_cop(0).valid;
        CopRequest held = h.system_cop(0).req;
        size_t at = h.cop(0).record().size();
        h.run_until([&] { return !h.system_cop(0).valid || h.system_cop(0).req != held; }, 3000,
                    "the handshake of the presented request");
        h.run(1500);
        size_t after = h.cop(0).record().size();
        std::printf("fail-stop: request %s at its start, %zu requests taken before, %zu after\n",
                    presented ? "presented" : "not presented", at - before, after - at);
        if (!presented) h.fail("no request was presented on system port 0 when fail-stop began");
        if (after - at > (presented ? 1u : 0u))
          h.fail(std::to_string(after - at) + " requests taken from system port 0 after fail-stop began");
        if (presented && (after == at || h.cop(0).record()[at].request != held))
          h.fail("the request presented when fail-stop began was not the one taken");
        if (h.cop(0).owed()) h.fail(std::to_string(h.cop(0).owed()) + " results still owed, fail-stop takes and drops them");
        if (h.cop_failstop_rises()) h.fail("a coprocessor valid rose in fail-stop");
      }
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
  Harness h(o, p, system_config(o), argc, argv);
  h.configure_cop(cop_config(o, true, 150));
  if (ports_present(h)) {
    watch_readies(h);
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
        h.run_until([&] { return h.cop(0).owed() && h.cop(1).owed(); }, 3000, "results owed on both ports");
        std::printf("lock entry requested with %zu and %zu results owed\n", h.cop(0).owed(), h.cop(1).owed());
        uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
        h.apb_write(reg::CTRL, ctrl);
        if (h.run_until([&] { return h.core(1).in_reset(); }, 20000, "the lock-entry reset")) {
          if (h.cop(0).owed() || h.cop(1).owed())
            h.fail("lock entry reset the cores with coprocessor results owed");
          h.set_split(false);
          if (h.run_until([&] { return !h.core(0).in_reset() && !h.core(0).halted() && h.fence_open() &&
                                       !(read_reg(h, reg::STATUS) & reg::STATUS_MODE); },
                          20000, "lock mode with the fence open"))
            h.finish(expected, true);
        }
      }
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Core-domain reset in mid-traffic
// ----------------------------------------------------------------------------
// A request presented by the cores in the first cycles after the reset
// gets no ready and never reaches a system port.
void test_cop_reset(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = cop_program(o, 200);
  Expected expected = ideal_run(p, failures);
  Harness h(o, p, system_config(o), argc, argv);
  h.configure_cop(cop_config(o, true, 60));
  if (ports_present(h)) {
    watch_readies(h);
    power_up(h);
    if (wait_running(h)) {
      Random random(o.seed * 41 + 9);
      h.run(600 + random.below(1000));
      h.run_until([&] { return h.cop(0).owed() >= 2 && h.system_cop(0).valid; }, 4000,
                  "results owed and a request on system port 0");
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
        if (h.system_cop(0).valid || h.system_cop(1).valid)
          h.fail("a system coprocessor port presented a request " + std::to_string(k) + " cycles after the reset");
      }
      h.set_output_hook({});
      if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
      if (wait_running(h)) {
        h.finish(expected, true);
        print_traffic(h);
      }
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
  Harness h(o, p, system_config(o), argc, argv);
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
  if (ports_present(h)) {
    watch_readies(h);
    power_up(h);
    if (flips && h.core_count() != 3) h.fail("the 3-core test runs on the 3-core harness");
    if (wait_running(h) && flips) {
      h.run(1000 + random.below(1000));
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
        if (!h.fence().injections.empty()) {
          const Injection &inj = h.fence().injections.back();
          if (inj.admit_latency < 0 || inj.admit_latency > 3)
            h.fail("no-majority flip fenced after " + std::to_string(inj.admit_latency) + " cycles, target 3");
        }
      }
    }
    if (!h.failed() || flips == 0) {
      if (h.failstop())
        h.fail("fail-stop");
      else
        h.finish(expected, flips == 0);
      print_traffic(h);
    }
  }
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
    auto &r              = test_registry();
    r["cop_model"]       = test_cop_model;
    r["cop_lock"]        = test_cop_lock;
    r["cop_split"]       = test_cop_split;
    r["cop_req_flip"]    = test_cop_req_flip;
    r["cop_result_flip"] = test_cop_result_flip;
    r["cop_drain"]       = test_cop_drain;
    r["cop_silent"]      = test_cop_silent;
    r["cop_halt"]        = test_cop_halt;
    r["cop_failstop"]    = test_cop_failstop;
    r["cop_mode"]        = test_cop_mode;
    r["cop_reset"]       = test_cop_reset;
    r["cop3_lock"]       = test_cop3_lock;
    r["cop3_minority"]   = test_cop3_minority;
    r["cop3_no_majority"] = test_cop3_no_majority;
  }
} registrar;

}  // namespace
