// ============================================================================
// tests_tmr.cpp  Model self-test of the triple-core rules
// ============================================================================

#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "axi_models.h"
#include "direct_rig.h"
#include "harness.h"
#include "test_common.h"
#include "tmr_model.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// ----------------------------------------------------------------------------
// Three program models voted on ideal TCM and system models
// ----------------------------------------------------------------------------
enum class Phase { RUN, HALT, SAVE, RESET, RESTORE, RESUME };

struct Flip {
  uint64_t cycle = 0;   // 0 never
  int      core  = 0;
  int      bit   = 0;   // output bit, or state bit with a state word
  int      word  = -1;  // state word, -1 for an output bit
  bool     stuck = false;
  // Counted from the start of this phase of the first forward recovery
  bool     in_phase = false;
  Phase    phase    = Phase::RUN;
};

struct TripleConfig {
  ProgramConfig     program;
  SubordinateConfig system;
  uint32_t          policy = 0x6404;
  std::vector<Flip> flips;
  uint64_t          max_cycles = 2000000;
};

struct TripleResult {
  std::string error;
  TmrOutcome  last;               // the rollback or fail-stop that ended the run, if any
  uint64_t    end_cycle = 0;
  std::vector<int> forward_cores;
  std::vector<uint64_t> forward_cycles;
  std::vector<int> retired_cores;
};

class TripleRig {
 public:
  explicit TripleRig(const TripleConfig &config)
      : config_(config),
        cores_(make_cores(config.program, MAX_CORES)),
        space_(config.program.seed),
        system_("triple", space_, config.system),
        monitor_("triple"),
        tcm_(TCM_WORDS, 0),
        model_(3) {
    model_.configure(config.policy);
    model_.reset();
  }

  TripleResult run();
  Expected expected(int core) const;
  const TmrModel &model() const { return model_; }
  const CoreModel &core(int n) const { return *cores_[size_t(n)]; }

 private:
  bool flip_due(const Flip &f, uint64_t cycle) const;

  TripleConfig config_;
  std::vector<std::unique_ptr<CoreModel>> cores_;
  SystemSpace space_;
  AxiSubordinate system_;
  AxiMonitor monitor_;
  std::vector<uint64_t> tcm_;
  TmrModel model_;
  Phase phase_ = Phase::RUN;
  uint64_t phase_start_ = 0;
  bool first_forward_ = true;
  std::vector<std::pair<Phase, uint64_t>> phase_starts_;
};

bool TripleRig::flip_due(const Flip &f, uint64_t cycle) const {
  if (!f.cycle) return false;
  if (!f.in_phase) return f.stuck ? cycle >= f.cycle : cycle == f.cycle;
  for (const auto &p : phase_starts_)
    if (p.first == f.phase) return cycle == p.second + f.cycle;
  return false;
}

TripleResult TripleRig::run() {
  TripleResult result;
  std::vector<uint64_t> saved;
  size_t restore_index = 0;
  bool tcm_read = false;
  uint16_t tcm_read_addr = 0;
  uint64_t forward_start = 0;
  std::vector<size_t> errors_seen(MAX_CORES, 0);
  auto enter = [&](Phase p, uint64_t cycle) {
    phase_       = p;
    phase_start_ = cycle;
    if (first_forward_) phase_starts_.push_back({p, cycle});
  };

  for (uint64_t cycle = 0; cycle < config_.max_cycles; ++cycle) {
    CoreIn in;
    in.rst_n = cycle >= 4;
    if (cycle == 4) {
      model_.reset_released();
      model_.resume();
    }
    apply_rsp(in, system_.out());
    in.tcm_ready = true;
    if (tcm_read) in.tcm_rdata = tcm_[tcm_read_addr];

    // Outputs with the injected faults, then the vote
    std::array<CoreOut, MAX_CORES> outs;
    for (int n = 0; n < MAX_CORES; ++n) outs[size_t(n)] = cores_[size_t(n)]->out();
    for (const auto &f : config_.flips) {
      if (!flip_due(f, cycle)) continue;
      if (f.word >= 0)
        cores_[size_t(f.core)]->flip_state(f.word, f.bit);
      else
        flip_core_out(outs[size_t(f.core)], f.bit);
    }
    CoreOut voted = vote(outs[0], outs[1], outs[2]);
    uint8_t named = named_cores(outs[0], outs[1], outs[2]);
    TmrOutcome o  = model_.step(verdict(named, named, model_.excluded()));
    if (o.action == TmrAction::ROLLBACK || o.action == TmrAction::FAILSTOP) {
      result.last      = o;
      result.end_cycle = cycle;
      return result;
    }
    if (o.action == TmrAction::RETIRE) result.retired_cores.push_back(o.core);
    if (o.action == TmrAction::FORWARD) {
      result.forward_cores.push_back(o.core);
      forward_start = cycle;
      if (phase_ == Phase::RUN) enter(Phase::HALT, cycle);
    }

    // Forward recovery
    uint8_t active = uint8_t(~model_.excluded() & 7);
    switch (phase_) {
      case Phase::RUN: break;
      case Phase::HALT: {
        in.halt_req = true;
        bool halted = true;
        for (int n = 0; n < MAX_CORES; ++n)
          if (active >> n & 1) halted = halted && outs[size_t(n)].halted;
        if (halted) {
          enter(Phase::SAVE, cycle);
          saved.clear();
        }
        if (cycle - phase_start_ > 5000) result.error = "cores did not halt within 5000 cycles";
        break;
      }
      case Phase::SAVE:
        in.halt_req   = true;
        in.save_req   = saved.empty();
        in.save_ready = true;
        if (voted.save_valid) {
          for (int n = 0; n < MAX_CORES; ++n)
            if ((active >> n & 1) && outs[size_t(n)].save_data != voted.save_data)
              result.error = "save word " + std::to_string(saved.size()) + " differs in an unmasked core";
          saved.push_back(voted.save_data);
          if (voted.save_last) {
            if (saved.size() != size_t(STATE_WORDS))
              result.error = "save stream of " + std::to_string(saved.size()) + " words";
            model_.commit();
            enter(Phase::RESET, cycle);
          }
        }
        break;
      case Phase::RESET:
        in.halt_req = true;
        in.rst_n    = cycle - phase_start_ > 16;
        if (in.rst_n) {
          enter(Phase::RESTORE, cycle);
          restore_index = 0;
          tcm_read      = false;
          system_.reset();
        }
        break;
      case Phase::RESTORE:
        in.halt_req = true;
        if (restore_index < saved.size()) {
          in.rest_valid = true;
          in.rest_data  = saved[restore_index];
          in.rest_last  = restore_index + 1 == saved.size();
        }
        if (in.rest_valid && voted.rest_ready && ++restore_index == saved.size()) enter(Phase::RESUME, cycle);
        break;
      case Phase::RESUME:
        in.resume = true;
        model_.resume();
        result.forward_cycles.push_back(cycle - forward_start);
        first_forward_ = false;
        for (int n = 0; n < MAX_CORES; ++n) errors_seen[size_t(n)] = cores_[size_t(n)]->errors().size();
        phase_ = Phase::RUN;
        break;
    }
    if (!in.rst_n) {
      system_.reset();
      monitor_.reset();
    }

    // Voted TCM request, with the second instance checked as the block does
    TcmRequest first  = tcm_request(voted);
    TcmRequest second = vote(tcm_request(outs[0]), tcm_request(outs[1]), tcm_request(outs[2]));
    if (first != second) result.error = "voted TCM requests differ without a forced bit";
    tcm_read = false;
    if (first.req && in.tcm_ready) {
      if (first.we) {
        uint64_t m        = strobe_mask(first.wstrb);
        tcm_[first.addr] = (tcm_[first.addr] & ~m) | (first.wdata & m);
      } else {
        tcm_read      = true;
        tcm_read_addr = first.addr;
      }
    }

    AxiReq req = axi_req(voted);
    monitor_.observe(req, system_.out(), cycle);
    system_.step(req);
    for (int n = 0; n < MAX_CORES; ++n) {
      CoreIn own = in;
      if (model_.retired() >> n & 1) own.rst_n = false;
      cores_[size_t(n)]->step(own);
    }

    // Errors of a masked core are ignored, because its inputs no longer
    // follow its own outputs
    for (int n = 0; n < MAX_CORES; ++n) {
      if (model_.excluded() >> n & 1) continue;
      const auto &errors = cores_[size_t(n)]->errors();
      if (errors.size() > errors_seen[size_t(n)]) result.error = "core " + std::to_string(n) + ": " + errors.back();
    }
    if (!system_.errors().empty()) result.error = system_.errors().front();
    if (!monitor_.errors().empty()) result.error = monitor_.errors().front();
    if (!result.error.empty()) {
      result.end_cycle = cycle;
      return result;
    }

    bool finished = phase_ == Phase::RUN && system_.idle();
    for (int n = 0; n < MAX_CORES; ++n)
      if (!(model_.retired() >> n & 1)) finished = finished && cores_[size_t(n)]->finished();
    if (finished) {
      result.end_cycle = cycle;
      return result;
    }
  }
  result.error = "program did not finish within " + std::to_string(config_.max_cycles) + " cycles";
  return result;
}

Expected TripleRig::expected(int core) const {
  Expected e;
  for (const auto &l : cores_[size_t(core)]->loads()) e.loads[l.pc] = l.value;
  e.memory      = space_.memory;
  e.device      = space_.device;
  e.tcm         = tcm_;
  e.ni_accesses = space_.ni_log.size();
  e.cycles      = cores_[size_t(core)]->cycles();
  return e;
}

std::string image_differences(const Expected &got, const Expected &ideal) {
  size_t bad = 0;
  for (const auto &kv : got.loads) {
    auto it = ideal.loads.find(kv.first);
    if (it == ideal.loads.end() || it->second != kv.second) bad++;
  }
  if (bad || got.loads.size() != ideal.loads.size()) return std::to_string(bad) + " loads differ";
  if (!got.memory.differences(ideal.memory).empty()) return "memory image differs";
  if (!got.device.differences(ideal.device).empty()) return "device image differs";
  if (got.tcm != ideal.tcm) return "TCM image differs";
  return "";
}

// ----------------------------------------------------------------------------
// Verdicts and the bitwise vote
// ----------------------------------------------------------------------------
void check_verdicts(const ProgramConfig &program, Failures &failures) {
  auto fail = [&](const std::string &text) { failures.push_back("verdict: " + text); };

  // A live output vector from the middle of a run
  CoreModel source(program);
  CoreIn in;
  for (int cycle = 0; cycle < 400; ++cycle) {
    in.rst_n     = cycle >= 4;
    in.tcm_ready = true;
    source.step(in);
  }
  const CoreOut base = source.out();

  // One core flipped on any bit is outvoted and named
  int wrong_vote = 0, wrong_name = 0;
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    for (int core = 0; core < MAX_CORES; ++core) {
      std::array<CoreOut, MAX_CORES> outs{base, base, base};
      flip_core_out(outs[size_t(core)], bit);
      if (!same_outputs(vote(outs[0], outs[1], outs[2]), base)) wrong_vote++;
      uint8_t named     = named_cores(outs[0], outs[1], outs[2]);
      VerdictResult v   = verdict(named, named, 0);
      if (v.verdict != Verdict::MINORITY || v.core != core) wrong_name++;
    }
  }
  if (wrong_vote) fail(std::to_string(wrong_vote) + " single flips changed the voted vector");
  if (wrong_name) fail(std::to_string(wrong_name) + " single flips not named as a minority of their core");

  // Different bits in two cores leave no majority, the same bit outvotes
  // the good core
  int two_core_misses = 0;
  for (int bit = 0; bit + 1 < CORE_OUT_W; bit += 7) {
    std::array<CoreOut, MAX_CORES> outs{base, base, base};
    flip_core_out(outs[0], bit);
    flip_core_out(outs[2], bit + 1);
    uint8_t named = named_cores(outs[0], outs[1], outs[2]);
    if (verdict(named, named, 0).verdict != Verdict::NO_MAJORITY) two_core_misses++;
  }
  if (two_core_misses) fail(std::to_string(two_core_misses) + " two-core flips not seen as no majority");
  {
    std::array<CoreOut, MAX_CORES> outs{base, base, base};
    flip_core_out(outs[0], 40);
    flip_core_out(outs[1], 40);
    uint8_t named   = named_cores(outs[0], outs[1], outs[2]);
    VerdictResult v = verdict(named, named, 0);
    if (v.verdict != Verdict::MINORITY || v.core != 2 || !same_outputs(vote(outs[0], outs[1], outs[2]), outs[0]))
      fail("identical flips in two cores did not outvote core 2");
  }

  // Masks, retirement and copy disagreement, by the rows of the verdict table
  struct Row {
    uint8_t named0, named1, excluded;
    Verdict verdict;
    int     core;
  };
  static const Row rows[] = {
      {0, 0, 0, Verdict::PASS, -1},        {1, 1, 0, Verdict::MINORITY, 0},
      {4, 4, 0, Verdict::MINORITY, 2},     {2, 0, 0, Verdict::NO_MAJORITY, -1},
      {3, 3, 0, Verdict::NO_MAJORITY, -1}, {7, 7, 0, Verdict::NO_MAJORITY, -1},
      {2, 2, 2, Verdict::PASS, -1},        {1, 1, 2, Verdict::NO_MAJORITY, -1},
      {3, 3, 2, Verdict::NO_MAJORITY, -1}, {0, 4, 4, Verdict::NO_MAJORITY, -1},
  };
  for (const Row &r : rows) {
    VerdictResult v = verdict(r.named0, r.named1, r.excluded);
    if (v.verdict != r.verdict || v.core != r.core) {
      char text[120];
      std::snprintf(text, sizeof text, "names %u and %u with %u excluded gave %s of core %d", r.named0, r.named1,
                    r.excluded, verdict_name(v.verdict), v.core);
      fail(text);
    }
  }

  // A forced bit on one voted TCM request shows in the compare
  TcmRequest request = tcm_request(base);
  TcmRequest forced  = request;
  forced.addr ^= 1u << 4;
  if (vote(request, request, request) != request || forced == request)
    fail("voted TCM request compare does not see a forced address bit");
}

// ----------------------------------------------------------------------------
// Counting, retirement and collisions
// ----------------------------------------------------------------------------
void check_policy(Failures &failures) {
  auto fail = [&](const std::string &text) { failures.push_back("policy: " + text); };
  auto minority = [](int core) {
    VerdictResult v;
    v.verdict = Verdict::MINORITY;
    v.core    = core;
    return v;
  };
  VerdictResult pass;
  VerdictResult none;
  none.verdict = Verdict::NO_MAJORITY;
  auto running = [](TmrModel &m) {
    m.reset();
    m.reset_released();
    m.resume();
  };

  // Forward recoveries up to the limit, then retirement
  TmrModel m(3);
  running(m);
  for (int k = 0; k < 3; ++k) {
    TmrOutcome o = m.step(minority(1));
    if (o.action != TmrAction::FORWARD || o.fence) fail("minority " + std::to_string(k) + " gave " + action_name(o.action));
    if (m.masked() != 2) fail("core 1 not masked during its forward recovery");
    m.commit();
    m.resume();
  }
  if (m.count(1) != 3 || m.resyncs() != 3 || m.masked() != 0) fail("three forward recoveries not counted");
  TmrOutcome o = m.step(minority(1));
  if (o.action != TmrAction::RETIRE || m.retired() != 2 || m.count(1) != 4)
    fail(std::string("fourth minority gave ") + action_name(o.action));
  // The name of the retiring minority sets the mask, which the next recovery
  // clears.
  if (m.core_status() != (0x2u | 0x2u << 4 | 4u << 12)) fail("CORE_STATUS after retirement");
  uint64_t expected_status = 1ull << SRC_MINOR1 | 1ull << SRC_RETIRE1;
  if (m.status() != expected_status) fail("sources after retirement");
  if (m.step(pass).sources != 1ull << SRC_RETIRE1) fail("RETIRE1 not held raised");

  // The pair rolls back on every difference up to fail-stop
  for (int k = 0; k < 3; ++k) {
    o = m.step(none);
    if (o.action != TmrAction::ROLLBACK || !o.fence) fail("pair difference " + std::to_string(k) + " not a rollback");
    m.reset_released();
    m.resume();
  }
  if (m.fault_count() != 3 || m.retired() != 2) fail("pair rollbacks not counted, or the retirement was lost");
  if (m.step(none).action != TmrAction::FAILSTOP || !m.failstop()) fail("fourth pair rollback not a fail-stop");

  // Clear rule: the forward recovery's own commit is not counted
  m.configure(0x0204);
  running(m);
  m.step(minority(0));
  m.commit();
  m.resume();
  m.commit();
  if (m.count(0) != 1) fail("count cleared before CLEAR_EPOCHS commits");
  m.commit();
  if (m.count(0) != 0) fail("count not cleared after CLEAR_EPOCHS commits");

  // No majority before and after the commit of a forward recovery
  m.configure(0x6404);
  running(m);
  m.step(minority(2));
  o = m.step(none);
  if (o.action != TmrAction::ROLLBACK || !o.to_older || m.masked() || m.count(2) != 1)
    fail("no majority before the resync commit");
  m.reset_released();
  m.resume();
  m.step(minority(2));
  m.commit();
  o = m.step(none);
  if (o.action != TmrAction::ROLLBACK || o.to_older || m.masked()) fail("no majority after the resync commit");
  m.reset_released();
  if (m.step(minority(0)).action != TmrAction::ROLLBACK) fail("minority during a restore not taken as no majority");

  // A minority during a close turns it into the forward recovery
  running(m);
  m.close_started();
  if (m.step(minority(0)).action != TmrAction::FORWARD || !m.forward_running()) fail("minority during a close");
  if (m.step(minority(0)).action != TmrAction::NONE) fail("minority of the masked core not ignored");
  if (m.step(minority(1)).action != TmrAction::ROLLBACK) fail("second core's minority not a no majority");

  // Lock exit and split mode
  running(m);
  m.exit_started();
  if (m.step(minority(1)).action != TmrAction::FORWARD) fail("minority during a lock exit");
  m.commit();
  if (m.step(none).action != TmrAction::FAILSTOP) fail("no majority in the resync of a lock exit");
  running(m);
  m.exit_started();
  m.commit();
  m.resume();
  if (m.step(none).action != TmrAction::NONE) fail("verdict formed in split mode");
  if (m.step(pass, true).action != TmrAction::FAILSTOP) fail("recover request in split mode");

  // Reactions of the new sources
  RegisterModel regs(3);
  uint32_t react = regs.value(reg::FCU_REACT + 12);
  regs.write(reg::FCU_REACT + 12, (react & ~0xfu) | uint32_t(REACT_RECOVER), 0xf);
  running(m);
  o = m.step(minority(0), false, &regs);
  if (o.action != TmrAction::ROLLBACK || m.count(0) != 1) fail("MINOR0 with a recover reaction");
  if (m.step(minority(0), false, &regs).action != TmrAction::NONE) fail("minority in the reset hold not joined");

  // A no majority with the comparator sources set to log fences without a
  // recovery
  RegisterModel quiet(3);
  quiet.write(reg::FCU_REACT, quiet.value(reg::FCU_REACT) & ~0x77u, 0xf);
  running(m);
  o = m.step(none, false, &quiet);
  if (o.action != TmrAction::NONE || !o.fence || m.fault_count() != 0) fail("no majority with CMP0 and CMP1 at log");

  // The 2-core build
  TmrModel dual(2);
  running(dual);
  if (dual.step(minority(0)).action != TmrAction::ROLLBACK || dual.core_status() != 0)
    fail("2-core mismatch not a rollback");
}

void check_registers(Failures &failures) {
  auto fail = [&](const std::string &text) { failures.push_back("registers: " + text); };
  RegisterModel three(3), two;
  if (three.read(reg::CONFIG).data != 3 || two.read(reg::CONFIG).data != 2) fail("CONFIG.CORES");
  if (two.read(reg::CORE_STATUS).slverr || two.read(reg::RESYNC_COUNT).slverr)
    fail("core configuration registers not mapped with two cores");
  if (!three.write(reg::CONFIG, 1, 0xf).slverr) fail("CONFIG written");
  if (three.write(reg::SKEW, 2, 0xf).slverr || three.read(reg::SKEW).data != 0) fail("SKEW with three cores");
  if (two.write(reg::SKEW, 2, 0xf).slverr || two.read(reg::SKEW).data != 2) fail("SKEW with two cores");
  three.write(reg::LOCK, 1, 0xf);
  if (!three.write(reg::SKEW, 1, 0xf).slverr) fail("locked SKEW written with three cores");
  if (three.value(reg::FCU_REACT + 12) != 0x00111000 || two.value(reg::FCU_REACT + 12) != 0)
    fail("FCU_REACT 3 reset value");
  if (three.read(reg::CORE_STATUS).mask != 0 || three.read(reg::RESYNC_COUNT).slverr)
    fail("CORE_STATUS and RESYNC_COUNT mapped and unpredicted");
  if (std::string(source_name(SRC_RETIRE2, 3)) != "RETIRE2" || std::string(source_name(SRC_MINOR0)) != "UNUSED")
    fail("source names");
}

// ----------------------------------------------------------------------------
// Runs of three program models
// ----------------------------------------------------------------------------
struct RunCase {
  std::string name;
  std::vector<Flip> flips;
  TmrAction end = TmrAction::NONE;   // rollback or fail-stop expected to end the run
  bool     to_older = false;
  std::vector<int> forward;
  int      retired = -1;
};

void run_case(const ProgramConfig &program, const Expected &ideal, const RunCase &c, Failures &failures) {
  TripleConfig config;
  config.program               = program;
  config.system.seed           = program.seed;
  config.system.ready_chance   = 0.7;
  config.system.valid_chance   = 0.8;
  config.flips                 = c.flips;
  TripleRig rig(config);
  TripleResult r = rig.run();
  auto fail      = [&](const std::string &text) { failures.push_back(c.name + ": " + text); };

  std::printf("%-38s forward %zu, retired %zu, end %s at cycle %llu", c.name.c_str(), r.forward_cores.size(),
              r.retired_cores.size(), action_name(r.last.action), (unsigned long long)r.end_cycle);
  for (uint64_t cycles : r.forward_cycles) std::printf(", %llu cycles", (unsigned long long)cycles);
  std::printf("\n");

  if (!r.error.empty()) fail(r.error);
  if (r.forward_cores != c.forward) fail("forward recoveries of other cores than expected");
  if (c.retired >= 0 && (r.retired_cores.size() != 1 || r.retired_cores[0] != c.retired))
    fail("core " + std::to_string(c.retired) + " not retired");
  if (r.last.action != c.end) {
    fail(std::string("run ended with ") + action_name(r.last.action) + ", expected " + action_name(c.end));
    return;
  }
  if (c.end != TmrAction::NONE) {
    if (!r.last.fence || r.last.to_older != c.to_older) fail("rollback without the fence or to the wrong checkpoint");
    return;
  }
  if (r.last.fence) fail("fence closed");
  int reader = 0;
  while (rig.model().excluded() >> reader & 1 || (!c.forward.empty() && c.forward[0] == reader)) reader++;
  std::string difference = image_differences(rig.expected(reader), ideal);
  if (!difference.empty()) fail(difference);
  for (int core : c.forward)
    if (!(rig.model().status() >> (SRC_MINOR0 + core) & 1)) fail("MINOR" + std::to_string(core) + " not raised");
}

void check_runs(const Options &o, Failures &failures) {
  ProgramConfig p;
  p.seed      = o.seed;
  p.ops       = 4000;
  p.bstore_pm = 20;
  p.bload_pm  = 20;
  Expected ideal = reference_run(p, failures);

  std::vector<RunCase> cases;
  cases.push_back({"fault-free", {}, TmrAction::NONE, false, {}, -1});

  // A transient in each core in turn, on outputs and on a state word
  static const int output_bits[] = {3, 97, 205, 330};
  for (int core = 0; core < MAX_CORES; ++core) {
    for (int k = 0; k < 4; ++k) {
      Flip f;
      f.cycle = 1500 + uint64_t(k) * 311;
      f.core  = core;
      f.bit   = output_bits[k];
      cases.push_back({"output bit " + std::to_string(f.bit) + " core " + std::to_string(core), {f},
                       TmrAction::NONE, false, {core}, -1});
    }
    Flip s;
    s.cycle = 2100;
    s.core  = core;
    s.word  = CoreModel::PC;
    s.bit   = 2;
    cases.push_back({"state word PC core " + std::to_string(core), {s}, TmrAction::NONE, false, {core}, -1});
  }

  // Different bits in two cores in one cycle
  {
    Flip a, b;
    a.cycle = b.cycle = 1800;
    a.core  = 0;
    a.bit   = 100;
    b.core  = 1;
    b.bit   = 101;
    cases.push_back({"two cores, different bits", {a, b}, TmrAction::ROLLBACK, false, {}, -1});
  }

  // A second core's transient in each phase of a forward recovery
  static const Phase phases[]      = {Phase::HALT, Phase::SAVE, Phase::RESET, Phase::RESTORE};
  static const char *phase_names[] = {"halt", "capture", "reset", "restore"};
  for (int k = 0; k < 4; ++k) {
    Flip first, second;
    first.cycle     = 1500;
    first.core      = 2;
    first.bit       = 97;
    second.cycle    = 2;
    second.core     = 0;
    second.bit      = 205;
    second.in_phase = true;
    second.phase    = phases[k];
    cases.push_back({std::string("second transient in ") + phase_names[k], {first, second}, TmrAction::ROLLBACK,
                     k < 2, {2}, -1});
  }

  // A permanent fault through retirement, then a transient in the pair
  {
    Flip stuck, later;
    stuck.cycle = 1200;
    stuck.core  = 1;
    stuck.bit   = 330;
    stuck.stuck = true;
    later.cycle = 3000;
    later.core  = 2;
    later.bit   = 3;
    cases.push_back({"permanent fault core 1", {stuck}, TmrAction::NONE, false, {1, 1, 1}, 1});
    cases.push_back({"permanent fault, then pair transient", {stuck, later}, TmrAction::ROLLBACK, false, {1, 1, 1}, 1});
  }

  for (const RunCase &c : cases) run_case(p, ideal, c, failures);
}

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
void test_model_selftest_tmr(const Options &o, int, char **, Failures &failures) {
  ProgramConfig p;
  p.seed = o.seed;
  check_verdicts(p, failures);
  check_policy(failures);
  check_registers(failures);
  check_runs(o, failures);
}

struct TmrRegistrar {
  TmrRegistrar() { test_registry()["model_selftest_tmr"] = test_model_selftest_tmr; }
} tmr_registrar;

}  // namespace
