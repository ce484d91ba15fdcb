// ============================================================================
// harness.h  Lockstep harness around the Verilated top
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "axi_models.h"
#include "cop_model.h"
#include "core_model.h"
#include "direct_rig.h"
#include "ref_model.h"

class VerilatedContext;
class Vhwd_tb_top;

namespace hwd {

// ----------------------------------------------------------------------------
// Command-line options of one test
// ----------------------------------------------------------------------------
struct Options {
  std::string test;
  uint64_t seed        = 1;
  int      skew        = 0;
  uint64_t cycles      = 0;
  double   backpressure = 0.0;
  double   core_backpressure = 0.0;
  bool     errors      = false;
  int      injections  = 0;
  int      source      = -1;
  std::string filter;
  bool     tcm_only    = false;
  uint64_t watchdog    = 20000;
  bool     verbose     = false;
  // Reference clock period in ps, 50 MHz by default
  uint64_t ref_period  = 20000;
};

// ----------------------------------------------------------------------------
// One output flip and what it caused
// ----------------------------------------------------------------------------
struct Injection {
  int      core = 0;
  int      bit  = 0;
  uint64_t cycle = 0;
  std::string field;
  bool     in_window = false;
  int64_t  admit_latency = -1;
  int64_t  open_latency  = -1;
  int64_t  pins_latency  = -1;
};

struct FenceStats {
  std::vector<Injection> injections;
};

// ----------------------------------------------------------------------------
// Recovery signals sampled in the last cycle
// ----------------------------------------------------------------------------
struct RecoveryProbe {
  uint64_t cycle = 0;
  bool     discard = false;
  bool     replay  = false;
  bool     drain   = false;
  bool     resume  = false;
  uint32_t undo_count = 0;
  int      reads_outstanding = 0;
  std::array<CoreIn, 2>  core_in;
  std::array<CoreOut, 2> core_out;
};

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class Harness {
 public:
  Harness(const Options &options, const ProgramConfig &program, const SubordinateConfig &system,
          int argc, char **argv);
  ~Harness();

  // Time
  void cycle();
  void run(uint64_t count);
  bool run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what);
  uint64_t now() const { return cycle_; }

  // Resets
  void set_core_reset(bool asserted) { rst_asserted_ = asserted; }
  void set_ref_reset(bool asserted) { ref_rst_asserted_ = asserted; }
  bool core_reset() const { return rst_asserted_; }

  // Reference clock: period in ps, and a clock that stops at its current level
  void set_ref_period(uint64_t period_ps);
  void stop_ref_clock(bool stopped);
  uint64_t ref_cycles() const { return ref_cycles_; }
  uint64_t last_ref_edge_cycle() const { return last_ref_edge_cycle_; }

  // APB, checked against the register model unless told otherwise
  ApbResult apb_read(uint32_t addr, bool check = true);
  ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xf, bool check = true);

  // Stimulus
  void add_irq(const IrqPulse &pulse) { irqs_.push_back(pulse); }
  void flip_output(int core, int bit, uint64_t at_cycle);
  void flip_state(int core, int word, int bit) {
    release_.mismatch(cycle_);
    cores_[core]->flip_state(word, bit);
  }
  void force_alarm(int copy, bool enable, uint8_t value);
  void force_open(int copy, bool enable, bool value);
  void force_seq_reset(int copy, bool enable, bool value);
  // TCM write data stuck on path 0 (data bits) or 1 (check bits)
  void force_tcm(int path, bool enable, bool value, bool partial_only);
  void ext_alarm(int pair, int t, int f);
  // Drives a TCM request on a core port in place of the program model, core
  // 0 over [from, until) and core 1 over the same span lag cycles later.
  void present_tcm(const CoreOut &request, uint64_t from, uint64_t until, uint64_t lag);
  // Design assertions state fault-free behaviour, so a forced net turns them off.
  void assertions(bool on);
  // Replaces the TCM request of each core in every cycle while it is set. It
  // runs after present_tcm and sees the sample of the previous cycle in probe().
  using TcmDriver = std::function<void(int core, CoreOut &out)>;
  void set_tcm_driver(const TcmDriver &driver) { tcm_driver_ = driver; }
  // Changes what one core drives, after every other stimulus of the cycle
  void set_output_hook(const TcmDriver &hook) { output_hook_ = hook; }
  // Changes what one core drives to the block alone, once the block's
  // outputs of the cycle are known (given as now). The core models, the
  // monitors and the records keep the model's outputs. True when changed.
  using LateHook = std::function<bool(int core, CoreOut &out, const CoreIn &now)>;
  void set_late_hook(const LateHook &hook) { late_hook_ = hook; }
  // Fence latency of a flip that a hook made, measured as for flip_output
  void measure_flip(int core, uint64_t cycle, const std::string &field) {
    Injection inj;
    inj.core  = core;
    inj.cycle = cycle;
    inj.field = field;
    release_.mismatch(cycle);
    fence_.injections.push_back(inj);
    open_measurements_.push_back(fence_.injections.size() - 1);
  }

  // Observation
  bool failstop() const;
  bool fence_open() const;
  bool irq() const;
  bool nmi() const;
  uint64_t commits() const { return release_.commits(); }
  uint64_t fault_status();
  bool pins_toggling(uint64_t window);
  bool in_selftest() const;
  bool system_write_stalled() const;
  const CoreModel &core(int c) const { return *cores_[c]; }
  int core_count() const { return core_count_; }
  const CoreIn &core_in(int c) const { return core_in_[c]; }
  const CoreOut &core_driven(int c) const { return core_driven_[c]; }
  const SystemSpace &space() const { return space_; }
  RegisterModel &regs() { return regs_; }
  ReleaseChecker &release() { return release_; }
  FenceStats &fence() { return fence_; }
  uint64_t observed_stall() const { return observed_stall_; }
  uint64_t test_windows() const { return test_window_cycles_; }
  uint64_t restores_checked() const { return restores_checked_; }
  const RecoveryProbe &probe() const { return probe_; }
  int64_t measured_skew() const { return int64_t(core_release_cycle_[1]) - int64_t(core_release_cycle_[0]); }
  void reset_system_space();
  void clear_checkpoint() {
    checkpoint_.clear();
    capture_.clear();
    restore_index_ = 0;
  }
  // Split mode: port 1 carries core 1 and nothing is compared
  void set_split(bool split);
  bool split() const { return split_; }
  // Arms the split entry: port 1 gets a copy of the memory when the cores resume.
  void expect_split_entry() {
    split_entry_  = !split_;
    entry_halted_ = false;
  }
  // Split mode from a cycle the test knows, with port 1's copy of the memory
  void start_split() {
    split_space_ = space_;
    split_       = true;
    split_entry_ = false;
  }
  // Core whose save stream forms the checkpoint, core 1 for lock entry from core 1
  void set_capture_core(int core) { capture_core_ = core; }
  const SystemSpace &split_space() const { return split_space_; }
  // Port 0's memory takes port 1's, after a split mode in which core 1 ran alone
  void take_split_space() { space_ = split_space_; }
  uint64_t system_beats(int port) const { return system_beats_[port]; }
  bool system_r_waiting(int port) const;
  // System port model, for the tests that hold its readies
  AxiSubordinate &system_port(int port) { return *system_[port]; }
  // System port request and response of the last cycle
  const AxiReq &system_request(int port) const { return sys_req_[port]; }
  const AxiRsp &system_response(int port) const { return sys_rsp_[port]; }
  // Interrupt lines of one core alone, on top of the shared pulses
  void set_core_irq(int core, uint64_t lines) { core_irq_[core] = lines; }
  // Debug requests: spans on both cores' inputs, and one core's line alone
  void add_debug(const IrqPulse &pulse) { debug_.push_back(pulse); }
  void set_core_debug(int core, bool level) { core_debug_[core] = level; }
  // Checks the interrupt and debug lines to the cores every cycle
  void check_lines(bool on) {
    check_lines_ = on;
    lines_.set_skew(options.skew);
  }
  const LineChecker &lines() const { return lines_; }
  // Called at the end of every cycle
  void set_observer(const std::function<void()> &observer) { observer_ = observer; }
  // Re-evaluates every cycle with other AXI payloads on both core ports and
  // records each core ready that follows them
  void probe_payload(bool on, uint64_t seed) {
    payload_probe_ = on;
    payload_seed_  = seed;
  }
  struct PayloadCounts {
    uint64_t cycles = 0;
    uint64_t ni_valid = 0;
    uint64_t plain_valid = 0;
    uint64_t idle = 0;
  };
  const PayloadCounts &payload_counts() const { return payload_counts_; }
  const std::vector<std::string> &payload_dependence() const { return payload_dependence_; }
  // Random AW, W and AR payloads on core 0 while each valid is low, repeated
  // on core 1 S cycles later
  void idle_payload_noise(bool on) { idle_noise_ = on; }

  // Three cores: the cores that the sequencer sets aside (masked) and holds in
  // reset (retired), bit N for core N, read in the last cycle
  uint8_t core_mask() const { return core_mask_; }
  uint8_t core_hold() const { return core_hold_; }
  int seq_state() const;
  uint64_t discards() const { return discards_; }
  // Changes what one core takes from the block, after sampling and before the
  // core model steps
  using InputHook = std::function<void(int core, CoreIn &in)>;
  void set_input_hook(const InputHook &hook) { input_hook_ = hook; }

  // Coprocessor of each core, rebuilt with a configuration before the
  // block reset. Every coprocessor takes the same seed, so that in lock mode
  // they run in lockstep with their cores.
  void configure_cop(const CopConfig &config);
  CopModel &cop(int core) { return *cop_[size_t(core)]; }
  CopChecker &cop_checker() { return cop_check_; }
  // The design has the coprocessor ports
  // Requests that core N made since the block reset, as the core model saw
  // their handshakes
  const std::vector<CopRequest> &cop_issued(int core) const { return cop_issued_[size_t(core)]; }
  size_t cop_record_base(int core) const { return record_base_[size_t(core)]; }
  // Coprocessor port signals of the last cycle, as the block drove them
  const CopPortReq &cop_port(int core) const { return cop_port_[size_t(core)]; }
  bool cop_reset(int core) const { return !cop_rst_n_[size_t(core)]; }
  // Changes what coprocessor N presents to the block, after the model
  using CopHook = std::function<void(int core, CopPortRsp &rsp)>;
  void set_cop_hook(const CopHook &hook) { cop_hook_ = hook; }

  // End of test: close the last epoch, drain, compare with the expected run
  void finish(const Expected &expected, bool expect_clean);
  // Core whose program, loads and write responses finish() checks and whose
  // progress the watchdog follows, core 0 unless a test faults it
  void set_reference_core(int core) { reference_core_ = core; }
  void check_no_corruption();

  void fail(const std::string &reason);
  void note(const std::string &text);
  bool failed() const { return !failures_.empty(); }
  const std::vector<std::string> &failures() const { return failures_; }

  Options options;
  ProgramConfig program;

 private:
  void drive();
  void sample_and_step();
  void advance_ref(uint64_t until);
  void collect_errors();
  void probe_payload_step();
  void require_stuck_points(const char *force);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhwd_tb_top> top_;
  std::array<std::unique_ptr<CoreModel>, 3> cores_;
  std::array<CoreIn, 3> core_in_;
  std::array<CoreOut, 3> core_driven_;
  int core_count_ = 2;
  int reference_core_ = 0;
  SystemSpace space_;
  SystemSpace split_space_;
  bool split_ = false;
  bool split_entry_ = false;
  bool entry_halted_ = false;
  std::array<uint64_t, 2> system_beats_{0, 0};
  std::array<AxiReq, 2> sys_req_;
  std::array<AxiRsp, 2> sys_rsp_;
  std::array<uint64_t, 3> core_irq_{0, 0, 0};
  std::array<bool, 3> core_debug_{false, false, false};
  std::vector<IrqPulse> debug_;
  std::array<uint64_t, 3> irq_driven_{0, 0, 0};
  std::array<bool, 3> debug_driven_{false, false, false};
  bool check_lines_ = false;
  LineChecker lines_;
  std::function<void()> observer_;
  TcmDriver tcm_driver_;
  TcmDriver output_hook_;
  LateHook  late_hook_;
  void late_outputs();
  std::array<std::unique_ptr<CopModel>, 3> cop_;
  std::array<CopPortReq, 3> cop_port_;
  std::array<CopPortRsp, 3> cop_driven_;
  std::array<bool, 3> cop_rst_n_{false, false, false};
  std::array<size_t, 3> record_base_{0, 0, 0};
  std::array<std::vector<CopRequest>, 3> cop_issued_;
  CopHook cop_hook_;
  CopChecker cop_check_;
  bool cop_reported_ = false;
  void cop_fail(const std::string &text);
  void cop_step(bool in_reset);
  bool payload_probe_ = false;
  bool idle_noise_ = false;
  struct IdleNoise {
    AxiAx aw, ar;
    AxiW  w;
    bool  active = false;
  };
  std::deque<IdleNoise> idle_history_;
  void add_idle_noise(int core, CoreOut &out);
  uint64_t payload_seed_ = 0;
  PayloadCounts payload_counts_;
  std::vector<std::string> payload_dependence_;

  // Checkpoint reference: the compared save stream of the last commit
  std::vector<uint64_t> capture_;
  std::vector<uint64_t> checkpoint_;
  size_t restore_index_ = 0;
  int    capture_core_ = 0;
  uint64_t restores_checked_ = 0;
  std::array<std::unique_ptr<AxiSubordinate>, 2> system_;
  std::array<std::unique_ptr<AxiMonitor>, 2> core_monitor_;
  std::array<std::unique_ptr<AxiMonitor>, 2> system_monitor_;
  std::array<std::unique_ptr<StreamMonitor>, 4> stream_monitor_;
  RegisterModel regs_;
  ReleaseChecker release_;
  FenceStats fence_;
  RecoveryProbe probe_;
  std::vector<IrqPulse> irqs_;

  struct Flip {
    int core, bit;
    uint64_t cycle;
  };
  std::vector<Flip> flips_;
  std::vector<size_t> open_measurements_;

  // APB state
  enum class ApbPhase { IDLE, SETUP, ACCESS };
  ApbPhase apb_phase_ = ApbPhase::IDLE;
  bool     apb_write_ = false;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0;
  uint8_t  apb_strb_ = 0xf;
  int      apb_wait_ = 0;
  int      apb_wait_allowed_ = 0;
  uint64_t since_reset_ = 0;
  bool     apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool     apb_slverr_ = false;

  // Forces and alarms
  bool stuck_points_ = false;
  uint8_t alarm_force_ = 0, alarm_value_ = 0;
  uint8_t open_force_ = 0, open_value_ = 0;
  uint8_t seq_force_ = 0, seq_value_ = 0;
  uint8_t tcm_force_ = 0, tcm_value_ = 0, tcm_partial_ = 0;
  uint32_t alarm_t_ = 0xffffffff, alarm_f_ = 0;

  // Clocks and resets
  uint64_t cycle_ = 0;
  uint64_t repad_cycle_ = ~0ull;
  uint64_t time_ps_ = 0;
  uint64_t next_ref_edge_ = 0;
  bool     ref_clk_ = false;
  bool     rst_asserted_ = true;
  bool     ref_rst_asserted_ = true;
  uint64_t ref_cycles_ = 0;
  uint64_t ref_half_ps_ = 10000;
  bool     ref_stopped_ = false;
  uint64_t last_ref_edge_cycle_ = 0;

  // TCM request presented by the harness
  CoreOut  tcm_override_;
  uint64_t tcm_override_from_ = 0, tcm_override_until_ = 0, tcm_override_lag_ = 0;

  // Progress and statistics
  uint64_t last_progress_ = 0;
  uint64_t reset_cycles_ = 0;
  bool     reset_reported_ = false;
  uint64_t last_pc_ = 0;
  uint64_t observed_stall_ = 0;
  uint64_t test_window_cycles_ = 0;
  std::vector<uint8_t> pin_history_;
  std::vector<uint8_t> window_history_;
  std::array<bool, 2> core_released_{false, false};
  std::array<uint64_t, 2> core_release_cycle_{0, 0};

  // Three cores
  uint8_t   core_mask_ = 0;
  uint8_t   core_hold_ = 0;
  uint64_t  discards_  = 0;
  InputHook input_hook_;
  int  capture_source() const;
  uint64_t capture_word() const;
  void release_triple(const std::array<AxiReq, 2> &sys);

  std::vector<std::string> failures_;
};

// ----------------------------------------------------------------------------
// Test registry
// ----------------------------------------------------------------------------
using TestFunction = std::function<void(const Options &, int, char **, std::vector<std::string> &)>;
std::map<std::string, TestFunction> &test_registry();

}  // namespace hwd
