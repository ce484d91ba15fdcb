// ============================================================================
// harness.cpp  Lockstep harness around the Verilated top
// ============================================================================

#include <cstdlib>
#include "harness.h"

#include <algorithm>
#include <cstdio>

#include "Vhwd_tb_top.h"
#include "svdpi.h"
#include "verilated.h"

extern "C" int tb_core_count() __attribute__((weak));
extern "C" int tb_core_mask() __attribute__((weak));
extern "C" int tb_core_hold() __attribute__((weak));
extern "C" int tb_stuck_points() __attribute__((weak));
extern "C" int tb_stuck_asked() __attribute__((weak));

namespace hwd {

namespace {

constexpr uint64_t CORE_PERIOD_PS = 2353;  // 425 MHz

// A harness without the count is a 2-core build.
int read_core_count() {
  if (!tb_core_count) return 2;
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) return 2;
  svSetScope(scope);
  return tb_core_count() == 3 ? 3 : 2;
}

// Result of a function that the testbench exports, 0 on a build without it
int ask_testbench(int (*function)()) {
  if (!function) return 0;
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) return 0;
  svSetScope(scope);
  return function();
}

}  // namespace

std::map<std::string, TestFunction> &test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------
Harness::Harness(const Options &opts, const ProgramConfig &prog, const SubordinateConfig &system,
                 int argc, char **argv)
    : options(opts), program(prog), space_(prog.seed), split_space_(prog.seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_ = std::make_unique<Vhwd_tb_top>(context_.get());
  core_count_ = read_core_count();
  stuck_points_ = ask_testbench(tb_stuck_points) != 0;
  if (ask_testbench(tb_stuck_asked)) require_stuck_points("a +tb_stuck_* or +tb_cbuf_aw_fault plusarg");

  for (int c = 0; c < 2; ++c) {
    cores_[c] = std::make_unique<CoreModel>(prog);
    SubordinateConfig port = system;
    port.seed              = system.seed * 2 + c;
    system_[c] = std::make_unique<AxiSubordinate>("system port " + std::to_string(c), c ? split_space_ : space_, port);
    core_monitor_[c]       = std::make_unique<AxiMonitor>("core " + std::to_string(c) + " AXI");
    system_monitor_[c]     = std::make_unique<AxiMonitor>("system port " + std::to_string(c));
    stream_monitor_[c]     = std::make_unique<StreamMonitor>("core " + std::to_string(c) + " save stream");
    stream_monitor_[c + 2] = std::make_unique<StreamMonitor>("core " + std::to_string(c) + " restore stream");
  }
  if (core_count_ == 3) cores_[2] = std::make_unique<CoreModel>(prog);
  CopConfig cop;
  cop.seed = system.seed;
  configure_cop(cop);
  rst_asserted_     = true;
  ref_rst_asserted_ = true;
  set_ref_period(opts.ref_period);
  top_->i_clk       = 0;
  top_->i_ref_clk   = 0;
  top_->eval();
}

Harness::~Harness() { top_->final(); }

void Harness::fail(const std::string &reason) {
  if (failures_.size() < 64) failures_.push_back(reason);
  if (failures_.size() <= 8) std::printf("error: cycle %llu: %s\n", (unsigned long long)cycle_, reason.c_str());
}

void Harness::note(const std::string &text) { std::printf("%s\n", text.c_str()); }

// ----------------------------------------------------------------------------
// Clocks
// ----------------------------------------------------------------------------
void Harness::advance_ref(uint64_t until) {
  if (ref_stopped_) return;
  while (next_ref_edge_ <= until) {
    ref_clk_          = !ref_clk_;
    top_->i_ref_clk   = ref_clk_;
    top_->i_ref_rst_n = !ref_rst_asserted_;
    if (ref_clk_) ref_cycles_++;
    last_ref_edge_cycle_ = cycle_;
    top_->eval();
    next_ref_edge_ += ref_half_ps_;
  }
}

void Harness::set_ref_period(uint64_t period_ps) { ref_half_ps_ = std::max<uint64_t>(period_ps / 2, 1); }

// A restarted clock keeps the level it stopped at for one more half period.
void Harness::stop_ref_clock(bool stopped) {
  if (ref_stopped_ && !stopped) next_ref_edge_ = time_ps_ + ref_half_ps_;
  ref_stopped_ = stopped;
}

void Harness::cycle() {
  advance_ref(time_ps_ + CORE_PERIOD_PS / 2);
  context_->time(time_ps_ + CORE_PERIOD_PS / 2);
  top_->i_clk = 0;
  drive();
  top_->eval();
  if (late_hook_) late_outputs();
  if (payload_probe_) probe_payload_step();
  sample_and_step();
  advance_ref(time_ps_ + CORE_PERIOD_PS - 1);
  time_ps_ += CORE_PERIOD_PS;
  context_->time(time_ps_);
  top_->i_clk = 1;
  top_->eval();
  cycle_++;
  if (observer_) observer_();
  if (context_->gotError()) {
    fail("assertion failed in the simulation");
    context_->gotError(false);
  }
}

void Harness::run(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) cycle();
}

bool Harness::run_until(const std::function<bool()> &done, uint64_t limit, const std::string &what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    cycle();
  }
  if (done()) return true;
  fail(what + " did not happen within " + std::to_string(limit) + " cycles");
  return false;
}


// ----------------------------------------------------------------------------
// Drive
// ----------------------------------------------------------------------------
#define DRIVE_AX(port, ch, ax)                 \
  top_->i_##port##_##ch##id    = (ax).id;      \
  top_->i_##port##_##ch##addr  = (ax).addr;    \
  top_->i_##port##_##ch##len   = (ax).len;     \
  top_->i_##port##_##ch##size  = (ax).size;    \
  top_->i_##port##_##ch##burst = (ax).burst;   \
  top_->i_##port##_##ch##lock  = (ax).lock;    \
  top_->i_##port##_##ch##cache = (ax).cache;   \
  top_->i_##port##_##ch##prot  = (ax).prot;    \
  top_->i_##port##_##ch##qos   = (ax).qos;

#define DRIVE_CORE(port, o, irq_lines, dbg_line) \
  top_->i_##port##_dbg_req_in = (dbg_line);      \
  top_->i_##port##_awvalid = (o).aw_valid;        \
  DRIVE_AX(port, aw, (o).aw)                      \
  top_->i_##port##_wvalid     = (o).w_valid;      \
  top_->i_##port##_wdata      = (o).w.data;       \
  top_->i_##port##_wstrb      = (o).w.strb;       \
  top_->i_##port##_wlast      = (o).w.last;       \
  top_->i_##port##_bready     = (o).b_ready;      \
  top_->i_##port##_arvalid    = (o).ar_valid;     \
  DRIVE_AX(port, ar, (o).ar)                      \
  top_->i_##port##_rready     = (o).r_ready;      \
  top_->i_##port##_tcm_req    = (o).tcm_req;      \
  top_->i_##port##_tcm_we     = (o).tcm_we;       \
  top_->i_##port##_tcm_addr   = (o).tcm_addr;     \
  top_->i_##port##_tcm_wdata  = (o).tcm_wdata;    \
  top_->i_##port##_tcm_wstrb  = (o).tcm_wstrb;    \
  top_->i_##port##_irq_in     = (irq_lines);      \
  top_->i_##port##_halted     = (o).halted;       \
  top_->i_##port##_save_valid = (o).save_valid;   \
  top_->i_##port##_save_data  = (o).save_data;    \
  top_->i_##port##_save_last  = (o).save_last;    \
  top_->i_##port##_rest_ready = (o).rest_ready;

#define DRIVE_SYSTEM(port, r)              \
  top_->i_##port##_awready = (r).aw_ready; \
  top_->i_##port##_wready  = (r).w_ready;  \
  top_->i_##port##_bvalid  = (r).b_valid;  \
  top_->i_##port##_bid     = (r).b_id;     \
  top_->i_##port##_bresp   = (r).b_resp;   \
  top_->i_##port##_arready = (r).ar_ready; \
  top_->i_##port##_rvalid  = (r).r_valid;  \
  top_->i_##port##_rid     = (r).r_id;     \
  top_->i_##port##_rdata   = (r).r_data;   \
  top_->i_##port##_rresp   = (r).r_resp;   \
  top_->i_##port##_rlast   = (r).r_last;

#define DRIVE_COP(port, o)                        \
  top_->i_##port##_cop_valid  = (o).cop_valid;     \
  top_->i_##port##_cop_op     = (o).cop.op;        \
  top_->i_##port##_cop_tag    = (o).cop.tag;       \
  top_->i_##port##_cop_src_a  = (o).cop.src_a;     \
  top_->i_##port##_cop_src_b  = (o).cop.src_b;     \
  top_->i_##port##_cop_rready = (o).cop_rready;

#define DRIVE_COPROCESSOR(port, r)                 \
  top_->i_##port##_ready  = (r).ready;             \
  top_->i_##port##_rvalid = (r).rvalid;            \
  top_->i_##port##_rtag   = (r).result.tag;        \
  top_->i_##port##_rdata  = (r).result.data;       \
  top_->i_##port##_rerr   = (r).result.err;

#define SAMPLE_COP(port, in)                       \
  (in).cop_ready       = top_->o_##port##_cop_ready;  \
  (in).cop_rvalid      = top_->o_##port##_cop_rvalid; \
  (in).cop_result.tag  = top_->o_##port##_cop_rtag;   \
  (in).cop_result.data = top_->o_##port##_cop_rdata;  \
  (in).cop_result.err  = top_->o_##port##_cop_rerr;

#define SAMPLE_COPROCESSOR(port, r, rst_n)         \
  (r).valid     = top_->o_##port##_valid;          \
  (r).req.op    = top_->o_##port##_op;             \
  (r).req.tag   = top_->o_##port##_tag;            \
  (r).req.src_a = top_->o_##port##_src_a;          \
  (r).req.src_b = top_->o_##port##_src_b;          \
  (r).rready    = top_->o_##port##_rready;         \
  (rst_n)       = top_->o_##port##_rst_n;

#define SAMPLE_CORE(port, in)                      \
  (in).aw_ready   = top_->o_##port##_awready;      \
  (in).w_ready    = top_->o_##port##_wready;       \
  (in).b_valid    = top_->o_##port##_bvalid;       \
  (in).b_id       = top_->o_##port##_bid;          \
  (in).b_resp     = top_->o_##port##_bresp;        \
  (in).ar_ready   = top_->o_##port##_arready;      \
  (in).r_valid    = top_->o_##port##_rvalid;       \
  (in).r_id       = top_->o_##port##_rid;          \
  (in).r_data     = top_->o_##port##_rdata;        \
  (in).r_resp     = top_->o_##port##_rresp;        \
  (in).r_last     = top_->o_##port##_rlast;        \
  (in).tcm_ready  = top_->o_##port##_tcm_ready;    \
  (in).tcm_rdata  = top_->o_##port##_tcm_rdata;    \
  (in).tcm_err    = top_->o_##port##_tcm_err;      \
  (in).irq        = top_->o_##port##_irq;          \
  (in).dbg_req    = top_->o_##port##_dbg_req;      \
  (in).irq_hold   = top_->o_##port##_irq_hold;     \
  (in).halt_req   = top_->o_##port##_halt_req;     \
  (in).resume     = top_->o_##port##_resume;       \
  (in).rst_n      = top_->o_##port##_rst_n;        \
  (in).save_req   = top_->o_##port##_save_req;     \
  (in).save_ready = top_->o_##port##_save_ready;   \
  (in).rest_valid = top_->o_##port##_rest_valid;   \
  (in).rest_data  = top_->o_##port##_rest_data;    \
  (in).rest_last  = top_->o_##port##_rest_last;

#define SAMPLE_AX(port, ch, ax)                \
  (ax).id    = top_->o_##port##_##ch##id;      \
  (ax).addr  = top_->o_##port##_##ch##addr;    \
  (ax).len   = top_->o_##port##_##ch##len;     \
  (ax).size  = top_->o_##port##_##ch##size;    \
  (ax).burst = top_->o_##port##_##ch##burst;   \
  (ax).lock  = top_->o_##port##_##ch##lock;    \
  (ax).cache = top_->o_##port##_##ch##cache;   \
  (ax).prot  = top_->o_##port##_##ch##prot;    \
  (ax).qos   = top_->o_##port##_##ch##qos;

#define SAMPLE_SYSTEM(port, r)             \
  (r).aw_valid = top_->o_##port##_awvalid; \
  SAMPLE_AX(port, aw, (r).aw)              \
  (r).w_valid  = top_->o_##port##_wvalid;  \
  (r).w.data   = top_->o_##port##_wdata;   \
  (r).w.strb   = top_->o_##port##_wstrb;   \
  (r).w.last   = top_->o_##port##_wlast;   \
  (r).b_ready  = top_->o_##port##_bready;  \
  (r).ar_valid = top_->o_##port##_arvalid; \
  SAMPLE_AX(port, ar, (r).ar)              \
  (r).r_ready  = top_->o_##port##_rready;

void Harness::drive() {
  // Core outputs, with any flip scheduled for this cycle
  for (int c = 0; c < core_count_; ++c) {
    CoreOut o = cores_[c]->out();
    for (const Flip &f : flips_)
      if (f.core == c && f.cycle == cycle_) {
        Injection inj;
        inj.core  = c;
        inj.bit   = f.bit;
        inj.cycle = cycle_;
        inj.field = flip_core_out(o, f.bit);
        release_.mismatch(cycle_);
        fence_.injections.push_back(inj);
        open_measurements_.push_back(fence_.injections.size() - 1);
        if (options.verbose)
          std::printf("flip core %d bit %d (%s) at cycle %llu\n", c, f.bit, inj.field.c_str(),
                      (unsigned long long)cycle_);
      }
    uint64_t lag = c != 0 ? tcm_override_lag_ : 0;
    if (cycle_ >= tcm_override_from_ + lag && cycle_ < tcm_override_until_ + lag) {
      o.tcm_req   = tcm_override_.tcm_req;
      o.tcm_we    = tcm_override_.tcm_we;
      o.tcm_addr  = tcm_override_.tcm_addr;
      o.tcm_wdata = tcm_override_.tcm_wdata;
      o.tcm_wstrb = tcm_override_.tcm_wstrb;
    }
    if (tcm_driver_) tcm_driver_(c, o);
    if (idle_noise_) add_idle_noise(c, o);
    if (output_hook_) output_hook_(c, o);
    core_driven_[c] = o;
  }

  uint64_t irq_lines = 0;
  for (const auto &p : irqs_)
    if (cycle_ >= p.cycle && cycle_ < p.cycle + p.length) irq_lines |= 1ull << p.line;

  bool debug = false;
  for (const auto &p : debug_)
    if (cycle_ >= p.cycle && cycle_ < p.cycle + p.length) debug = true;
  for (int c = 0; c < core_count_; ++c) {
    irq_driven_[c]   = irq_lines | core_irq_[c];
    debug_driven_[c] = debug || core_debug_[c];
  }

  DRIVE_CORE(c0, core_driven_[0], irq_driven_[0], debug_driven_[0])
  DRIVE_CORE(c1, core_driven_[1], irq_driven_[1], debug_driven_[1])
  DRIVE_COP(c0, core_driven_[0])
  DRIVE_COP(c1, core_driven_[1])
  if (core_count_ == 3) {
    DRIVE_CORE(c2, core_driven_[2], irq_driven_[2], debug_driven_[2])
    DRIVE_COP(c2, core_driven_[2])
  }
  DRIVE_SYSTEM(s0, system_[0]->out())
  DRIVE_SYSTEM(s1, system_[1]->out())
  for (int c = 0; c < 3; ++c) {
    cop_driven_[size_t(c)] = cop_[size_t(c)]->out();
    if (cop_hook_ && c < core_count_) cop_hook_(c, cop_driven_[size_t(c)]);
  }
  DRIVE_COPROCESSOR(cp0, cop_driven_[0])
  DRIVE_COPROCESSOR(cp1, cop_driven_[1])
  if (core_count_ == 3) {
    DRIVE_COPROCESSOR(cp2, cop_driven_[2])
  }

  // APB
  top_->i_psel    = apb_phase_ != ApbPhase::IDLE;
  top_->i_penable = apb_phase_ == ApbPhase::ACCESS;
  top_->i_pwrite  = apb_write_;
  top_->i_paddr   = apb_addr_;
  top_->i_pwdata  = apb_wdata_;
  top_->i_pstrb   = apb_write_ ? apb_strb_ : 0;
  top_->i_pprot   = 0;

  top_->i_alarm_t = alarm_t_;
  top_->i_alarm_f = alarm_f_;

  top_->i_tb_alarm_force   = alarm_force_;
  top_->i_tb_alarm_value   = alarm_value_;
  top_->i_tb_open_force    = open_force_;
  top_->i_tb_open_value    = open_value_;
  top_->i_tb_seq_rst_force = seq_force_;
  top_->i_tb_seq_rst_value = seq_value_;
  top_->i_tb_tcm_force     = tcm_force_;
  top_->i_tb_tcm_value     = tcm_value_;
  top_->i_tb_tcm_partial   = tcm_partial_;

  top_->i_rst_n     = !rst_asserted_;
  top_->i_ref_rst_n = !ref_rst_asserted_;
}

// ----------------------------------------------------------------------------
// Readies against the payload of the same cycle
// ----------------------------------------------------------------------------
#define DRIVE_PAYLOAD(port, o)               \
  DRIVE_AX(port, aw, (o).aw)                 \
  DRIVE_AX(port, ar, (o).ar)                 \
  top_->i_##port##_wdata = (o).w.data;       \
  top_->i_##port##_wstrb = (o).w.strb;       \
  top_->i_##port##_wlast = (o).w.last;

// Noise starts once core 0 is out of reset, because the block's copy of core
// 0's outputs is cleared by its own reset and would differ from core 1's.
void Harness::add_idle_noise(int core, CoreOut &out) {
  auto next = [&] {
    payload_seed_ += 0x9e3779b97f4a7c15ull;
    uint64_t x = payload_seed_;
    x ^= x >> 30;
    x *= 0xbf58476d1ce4e5b9ull;
    x ^= x >> 27;
    x *= 0x94d049bb133111ebull;
    return x ^ (x >> 31);
  };
  if (core == 0) {
    IdleNoise n;
    for (AxiAx *ax : {&n.aw, &n.ar}) {
      uint64_t r = next();
      uint64_t page = (r & 3) == 0 ? NIDEV_BASE : (r & 3) == 1 ? DEV_BASE : (r >> 8 & 0xffff) << 12;
      ax->addr  = page + (r >> 32 & 0xff8);
      ax->id    = uint8_t(r >> 2 & 0xf);
      ax->len   = uint8_t(r >> 40 & 0xf);
      ax->size  = uint8_t(r >> 44 & 3);
      ax->burst = uint8_t(r >> 46 & 1);
      ax->cache = uint8_t(r >> 48 & 0xf);
      ax->prot  = uint8_t(r >> 52 & 7);
      ax->qos   = uint8_t(r >> 56 & 0xf);
    }
    n.w.data = next();
    n.w.strb = uint8_t(next());
    n.w.last = n.w.strb & 1;
    n.active = core_in_[0].rst_n && !rst_asserted_;
    idle_history_.push_back(n);
    while (idle_history_.size() > size_t(options.skew) + 1) idle_history_.pop_front();
  }
  if (idle_history_.size() < size_t(core ? options.skew : 0) + 1) return;
  const IdleNoise &n = core ? idle_history_.front() : idle_history_.back();
  if (!n.active) return;
  if (!out.aw_valid) out.aw = n.aw;
  if (!out.ar_valid) out.ar = n.ar;
  if (!out.w_valid) out.w = n.w;
}

void Harness::probe_payload_step() {
  constexpr int TRIES = 4;
  auto readies = [&] {
    return std::array<bool, 6>{bool(top_->o_c0_awready), bool(top_->o_c0_wready), bool(top_->o_c0_arready),
                               bool(top_->o_c1_awready), bool(top_->o_c1_wready), bool(top_->o_c1_arready)};
  };
  static const char *names[6] = {"core 0 AWREADY", "core 0 WREADY", "core 0 ARREADY",
                                 "core 1 AWREADY", "core 1 WREADY", "core 1 ARREADY"};
  auto next = [&] {
    payload_seed_ += 0x9e3779b97f4a7c15ull;
    uint64_t x = payload_seed_;
    x ^= x >> 30;
    x *= 0xbf58476d1ce4e5b9ull;
    x ^= x >> 27;
    x *= 0x94d049bb133111ebull;
    return x ^ (x >> 31);
  };
  auto address = [&](uint64_t original) {
    static const uint64_t bases[4] = {NIDEV_BASE, DEV_BASE, 0, 0};
    uint64_t pick = next();
    uint64_t base = bases[pick & 3];
    if ((pick & 3) == 3) return (original ^ next()) & 0xffffffffffull;
    return (base + (next() & 0xfff8)) & 0xffffffffffull;
  };
  auto shuffle = [&](AxiAx &ax) {
    uint64_t r = next();
    ax.id    = uint8_t(r & 0xf);
    ax.addr  = address(ax.addr);
    ax.len   = uint8_t(r >> 4 & 0xf);
    ax.size  = uint8_t(r >> 8 & 3);
    ax.burst = uint8_t(r >> 10 & 1);
    ax.cache = uint8_t(r >> 12 & 0xf);
    ax.prot  = uint8_t(r >> 16 & 7);
    ax.qos   = uint8_t(r >> 20 & 0xf);
  };

  const CoreOut &c0 = core_driven_[0];
  payload_counts_.cycles++;
  bool ni = (c0.aw_valid && regs_.in_ni_region(c0.aw.addr)) || (c0.ar_valid && regs_.in_ni_region(c0.ar.addr));
  bool plain = (c0.aw_valid && !regs_.in_ni_region(c0.aw.addr)) || (c0.ar_valid && !regs_.in_ni_region(c0.ar.addr));
  if (ni) payload_counts_.ni_valid++;
  if (plain) payload_counts_.plain_valid++;
  if (!c0.aw_valid && !c0.ar_valid) payload_counts_.idle++;

  std::array<bool, 6> base = readies();
  for (int k = 0; k < TRIES; ++k) {
    std::array<CoreOut, 2> other = {core_driven_[0], core_driven_[1]};
    for (auto &o : other) {
      shuffle(o.aw);
      shuffle(o.ar);
      o.w.data = next();
      o.w.strb = uint8_t(next());
      o.w.last = next() & 1;
    }
    DRIVE_PAYLOAD(c0, other[0])
    DRIVE_PAYLOAD(c1, other[1])
    top_->eval();
    std::array<bool, 6> seen = readies();
    for (int r = 0; r < 6; ++r)
      if (seen[size_t(r)] != base[size_t(r)] && payload_dependence_.size() < 16)
        payload_dependence_.push_back("cycle " + std::to_string(cycle_) + ": " + names[r] + " " +
                                      std::to_string(base[size_t(r)]) + " with the core's payload (" +
                                      to_string(c0.aw) + ", " + to_string(c0.ar) + "), " +
                                      std::to_string(seen[size_t(r)]) + " with (" + to_string(other[0].aw) +
                                      ", " + to_string(other[0].ar) + ")");
  }
  DRIVE_PAYLOAD(c0, core_driven_[0])
  DRIVE_PAYLOAD(c1, core_driven_[1])
  if (core_count_ == 3) {
    DRIVE_PAYLOAD(c2, core_driven_[2])
  }
  top_->eval();
}

// ----------------------------------------------------------------------------
// Outputs changed against the block's outputs of the same cycle
// ----------------------------------------------------------------------------
void Harness::late_outputs() {
  std::array<CoreIn, 3> now;
  SAMPLE_CORE(c0, now[0])
  SAMPLE_CORE(c1, now[1])
  if (core_count_ == 3) {
    SAMPLE_CORE(c2, now[2])
  }
  std::array<CoreOut, 3> late = core_driven_;
  bool changed = false;
  for (int c = 0; c < core_count_; ++c)
    if (late_hook_(c, late[size_t(c)], now[size_t(c)])) changed = true;
  if (!changed) return;
  DRIVE_CORE(c0, late[0], irq_driven_[0], debug_driven_[0])
  DRIVE_CORE(c1, late[1], irq_driven_[1], debug_driven_[1])
  if (core_count_ == 3) {
    DRIVE_CORE(c2, late[2], irq_driven_[2], debug_driven_[2])
  }
  top_->eval();
}

// ----------------------------------------------------------------------------
// Sample, check and step the models
// ----------------------------------------------------------------------------
void Harness::sample_and_step() {
  CoreIn &in0 = core_in_[0];
  CoreIn &in1 = core_in_[1];
  SAMPLE_CORE(c0, in0)
  SAMPLE_CORE(c1, in1)
  SAMPLE_COP(c0, in0)
  SAMPLE_COP(c1, in1)
  if (core_count_ == 3) {
    SAMPLE_CORE(c2, core_in_[2])
    SAMPLE_COP(c2, core_in_[2])
  }
  std::array<AxiReq, 2> sys;
  SAMPLE_SYSTEM(s0, sys[0])
  SAMPLE_SYSTEM(s1, sys[1])
  SAMPLE_COPROCESSOR(cp0, cop_port_[0], cop_rst_n_[0])
  SAMPLE_COPROCESSOR(cp1, cop_port_[1], cop_rst_n_[1])
  SAMPLE_COPROCESSOR(cp2, cop_port_[2], cop_rst_n_[2])
  bool in_reset = rst_asserted_;
  if (core_count_ == 3 && tb_core_mask && tb_core_hold) {
    svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
    if (scope) {
      svSetScope(scope);
      core_mask_ = uint8_t(tb_core_mask() & 7);
      core_hold_ = uint8_t(tb_core_hold() & 7);
    }
  }
  for (int port = 0; port < 2; ++port) {
    sys_req_[port] = sys[port];
    sys_rsp_[port] = system_[port]->out();
  }

  if (check_lines_) {
    LineSample l;
    uint32_t ctrl = regs_.value(reg::CTRL);
    l.rst_n     = !in_reset;
    l.discard   = top_->o_tb_discard;
    l.commit    = top_->o_tb_commit;
    l.resume    = in0.resume;
    l.split_req = ctrl & reg::CTRL_SPLIT_REQ;
    l.ni_taken  = (core_driven_[0].aw_valid && in0.aw_ready && regs_.in_ni_region(core_driven_[0].aw.addr)) ||
                 (core_driven_[0].ar_valid && in0.ar_ready && regs_.in_ni_region(core_driven_[0].ar.addr));
    l.lock_src  = ctrl & reg::CTRL_LOCK_SRC ? 1 : 0;
    l.irq_in    = {irq_driven_[0], irq_driven_[1]};
    l.dbg_in    = {debug_driven_[0], debug_driven_[1]};
    l.irq_out   = {in0.irq, in1.irq};
    l.dbg_out   = {in0.dbg_req, in1.dbg_req};
    l.hold_out  = {in0.irq_hold, in1.irq_hold};
    l.ni_sent   = (sys[0].aw_valid && sys_rsp_[0].aw_ready && regs_.in_ni_region(sys[0].aw.addr)) ||
                  (sys[0].ar_valid && sys_rsp_[0].ar_ready && regs_.in_ni_region(sys[0].ar.addr));
    lines_.sample(l, cycle_);
  }

  // Split entry
  // The copy is taken at every resume of both cores, because port 1 reads
  // memory as soon as core 1 resumes in split mode, before STATUS can be
  // polled. The first request on port 1 marks split mode.
  if (split_entry_ && !split_) {
    // A retired core stays in reset, so only the cores that run are waited for.
    bool halted = true;
    for (int c = 0; c < 2; ++c)
      if (!(core_hold_ >> c & 1)) halted = halted && cores_[c]->halted();
    if (entry_halted_ && !halted) split_space_ = space_;
    entry_halted_ = halted;
    if (sys[1].aw_valid || sys[1].w_valid || sys[1].ar_valid) {
      split_       = true;
      split_entry_ = false;
    }
  }

  // Protocol monitors
  for (int c = 0; c < 2; ++c) {
    const CoreOut &o = core_driven_[c];
    const CoreIn  &in = core_in_[c];
    AxiRsp rsp;
    rsp.aw_ready = in.aw_ready; rsp.w_ready = in.w_ready; rsp.b_valid = in.b_valid;
    rsp.b_id = in.b_id; rsp.b_resp = in.b_resp; rsp.ar_ready = in.ar_ready;
    rsp.r_valid = in.r_valid; rsp.r_id = in.r_id; rsp.r_data = in.r_data;
    rsp.r_resp = in.r_resp; rsp.r_last = in.r_last;
    if (in.rst_n && !in_reset) {
      core_monitor_[c]->observe(axi_req(o), rsp, cycle_);
      stream_monitor_[c]->observe(o.save_valid, in.save_ready, o.save_data, o.save_last, cycle_);
      stream_monitor_[c + 2]->observe(in.rest_valid, o.rest_ready, in.rest_data, in.rest_last, cycle_);
    } else {
      core_monitor_[c]->reset();
      stream_monitor_[c]->reset();
      stream_monitor_[c + 2]->reset();
    }
    bool driven = in.aw_ready || in.w_ready || in.ar_ready || in.tcm_ready || in.b_valid || in.r_valid ||
                  in.save_ready || in.rest_valid || in.rst_n || in.cop_ready || in.cop_rvalid;
    if (in_reset && reset_cycles_ >= 2 && !reset_reported_ && driven) {
      fail("core " + std::to_string(c) + " port drives a ready, valid or reset release during the block reset");
      reset_reported_ = true;
    }
    if (in.rst_n && !core_released_[c]) core_release_cycle_[c] = cycle_;
    core_released_[c] = in.rst_n;
  }
  for (int s = 0; s < 2; ++s) {
    if (in_reset) {
      std::string driven = std::string(sys[s].aw_valid ? " AWVALID" : "") + (sys[s].w_valid ? " WVALID" : "") +
                           (sys[s].ar_valid ? " ARVALID" : "") + (sys[s].b_ready ? " BREADY" : "") +
                           (sys[s].r_ready ? " RREADY" : "");
      if (reset_cycles_ >= 2 && !reset_reported_ && !driven.empty()) {
        fail("system port " + std::to_string(s) + " drives" + driven + " during the block reset");
        reset_reported_ = true;
      }
      system_monitor_[s]->reset();
      system_[s]->reset();
    } else {
      const AxiRsp &rsp = system_[s]->out();
      system_monitor_[s]->observe(sys[s], rsp, cycle_);
      system_beats_[s] += (rsp.r_valid && sys[s].r_ready) + (sys[s].w_valid && rsp.w_ready);
    }
  }

  // Reference checks of what the cores made and what left
  if (!in_reset && !split_ && core_count_ == 3) {
    release_triple(sys);
  } else if (!in_reset && !split_) {
    for (int c = 0; c < 2; ++c) {
      const CoreOut &o  = core_driven_[c];
      const CoreIn  &in = core_in_[c];
      if (!in.rst_n) continue;
      if (o.aw_valid && in.aw_ready) release_.core_aw(c, o.aw, cycle_, regs_.in_ni_region(o.aw.addr));
      if (o.w_valid && in.w_ready) release_.core_w(c, o.w);
      if (o.ar_valid && in.ar_ready) release_.core_ar(c, o.ar, cycle_);
    }
    const AxiRsp &r0 = system_[0]->out();
    if (sys[0].aw_valid && r0.aw_ready) release_.sys_aw(sys[0].aw, cycle_);
    if (sys[0].w_valid && r0.w_ready) release_.sys_w(sys[0].w, cycle_);
    if (sys[0].ar_valid && r0.ar_ready) release_.sys_ar(sys[0].ar, cycle_);
    if (r0.r_valid && sys[0].r_ready && r0.r_last) release_.sys_r_last(r0.r_id);
    if (sys[1].aw_valid || sys[1].w_valid || sys[1].ar_valid)
      fail("system port 1 presents a request in lock mode");
    // Core 1 makes its last handshakes of the dropped epoch up to S cycles
    // after the discard, so the records are padded once it has.
    if (top_->o_tb_discard) {
      release_.discard(false);
      repad_cycle_ = cycle_ + uint64_t(options.skew) + 1;
    } else if (cycle_ == repad_cycle_) {
      release_.discard();
    }
    if (failstop()) release_.failstop();
  }

  // Recovery probe, with the system reads still owed an RLAST
  {
    const AxiRsp &r0 = system_[0]->out();
    int reads        = probe_.reads_outstanding;
    if (sys[0].ar_valid && r0.ar_ready) reads++;
    if (r0.r_valid && sys[0].r_ready && r0.r_last) reads--;
    probe_.cycle             = cycle_;
    probe_.discard           = top_->o_tb_discard;
    probe_.replay            = top_->o_tb_replay;
    probe_.drain             = top_->o_tb_drain;
    probe_.resume            = top_->o_tb_resume;
    probe_.undo_count        = top_->o_tb_undo_count;
    probe_.reads_outstanding = in_reset ? 0 : std::max(reads, 0);
    probe_.core_in           = {core_in_[0], core_in_[1]};
    probe_.core_out          = {core_driven_[0], core_driven_[1]};
  }

  if (!in_reset) {
    // Save words of the capture core form the capture, a commit makes it the
    // checkpoint, and every restore must stream the checkpoint back.
    // A retired core 0 gets no restore, so another core's stream is checked
    int lead = 0;
    while (lead < core_count_ - 1 && (core_hold_ >> lead & 1)) lead++;
    const CoreOut &o0   = core_driven_[lead];
    const CoreIn  &rin  = core_in_[lead];
    const CoreOut &from = core_driven_[capture_source()];
    const CoreIn  &feed = core_in_[capture_source()];
    if (from.save_valid && feed.save_ready) {
      if (capture_.size() >= STATE_WORDS) capture_.clear();
      capture_.push_back(capture_word());
    }
    if (!feed.save_req && !from.save_valid && capture_.size() < STATE_WORDS) capture_.clear();
    // A recovery that starts during a restore puts the cores in reset, and
    // the next restore streams the checkpoint from its first word.
    if (!rin.rst_n) restore_index_ = 0;
    if (rin.rest_valid && o0.rest_ready) {
      if (checkpoint_.empty()) {
        if (!rin.rest_last) fail("restore of the empty checkpoint is longer than one word");
      } else if (restore_index_ >= checkpoint_.size() || rin.rest_data != checkpoint_[restore_index_]) {
        char text[160];
        uint64_t want = restore_index_ < checkpoint_.size() ? checkpoint_[restore_index_] : 0;
        std::snprintf(text, sizeof text,
                      "restore word %zu differs from the committed checkpoint (0x%016llx, expected 0x%016llx)",
                      restore_index_, (unsigned long long)rin.rest_data, (unsigned long long)want);
        fail(text);
      }
      restore_index_++;
      if (rin.rest_last) {
        if (!checkpoint_.empty() && restore_index_ != checkpoint_.size())
          fail("restore of " + std::to_string(restore_index_) + " words, the checkpoint has " +
               std::to_string(checkpoint_.size()));
        restore_index_ = 0;
        restores_checked_++;
      }
    }
    if (top_->o_tb_commit) {
      release_.commit();
      if (capture_.size() != STATE_WORDS && !split_)
        fail("commit after a capture of " + std::to_string(capture_.size()) + " words");
      checkpoint_ = capture_;
      capture_.clear();
    }
  }

  // Fence latency of each flip
  uint8_t admit = top_->o_tb_admit, open = top_->o_tb_open;
  uint8_t pins  = top_->o_failsafe;
  bool pins_stopped = !pin_history_.empty() && ((pins ^ pin_history_.back()) != 3);
  pin_history_.push_back(pins);
  window_history_.push_back(in_selftest());
  for (size_t k = 0; k < open_measurements_.size();) {
    Injection &inj = fence_.injections[open_measurements_[k]];
    int64_t age    = int64_t(cycle_ - inj.cycle);
    if (inj.admit_latency < 0 && admit != 3) inj.admit_latency = age;
    if (inj.open_latency < 0 && open != 3) inj.open_latency = age;
    if (inj.pins_latency < 0 && pins_stopped) inj.pins_latency = age;
    uint64_t compare_cycle = inj.cycle + 1 + (inj.core == 0 ? options.skew : 0);
    if (compare_cycle < window_history_.size() && window_history_[compare_cycle]) inj.in_window = true;
    bool done = inj.admit_latency >= 0 && inj.open_latency >= 0 && inj.pins_latency >= 0;
    if (done || age > 64)
      open_measurements_.erase(open_measurements_.begin() + long(k));
    else
      ++k;
  }

  // Stall seen from core 0: held by halts, quiesce or self-test
  if (!in_reset && in0.rst_n &&
      (in0.halt_req || core_driven_[0].halted || top_->o_tb_quiesce || top_->o_tb_test_busy))
    observed_stall_++;
  if (top_->o_tb_test_busy) test_window_cycles_++;
  if (in_reset && reset_cycles_ >= 2 && !reset_reported_ && top_->o_pready) {
    fail("PREADY during the block reset");
    reset_reported_ = true;
  }
  reset_cycles_ = in_reset ? reset_cycles_ + 1 : 0;
  since_reset_  = in_reset ? 0 : since_reset_ + 1;
  if (!in_reset) reset_reported_ = false;

  // Progress
  const CoreModel &progress = *cores_[reference_core_];
  if (progress.pc() != last_pc_ || (sys[0].aw_valid && system_[0]->out().aw_ready) || in_reset ||
      failstop()) {
    last_pc_       = progress.pc();
    last_progress_ = cycle_;
  }
  if (progress.finished()) last_progress_ = cycle_;
  // A stalled run ends here, so that a hang costs the watchdog's cycles and
  // never the wall-clock limit of the runner.
  if (cycle_ - last_progress_ == options.watchdog) {
    fail("no progress for " + std::to_string(options.watchdog) + " cycles (core " + std::to_string(reference_core_) +
         " at pc " + std::to_string(progress.pc()) + ")");
    std::printf("FAIL %s\n", failures_.back().c_str());
    std::fflush(stdout);
    std::exit(1);
  }

  // APB
  if (apb_phase_ == ApbPhase::ACCESS) {
    if (top_->o_pready) {
      apb_done_   = true;
      apb_rdata_  = top_->o_prdata;
      apb_slverr_ = top_->o_pslverr;
      apb_phase_  = ApbPhase::IDLE;
    } else if (++apb_wait_ == apb_wait_allowed_ + 1) {
      fail("PREADY low in cycle " + std::to_string(apb_wait_ + 1) + " of an APB access to " +
           std::to_string(apb_addr_));
    } else if (apb_wait_ > 16) {
      fail("APB access did not complete");
      apb_done_  = true;
      apb_phase_ = ApbPhase::IDLE;
    }
  } else if (apb_phase_ == ApbPhase::SETUP) {
    // The reference window may wait up to four cycles when its setup phase
    // falls in the first four cycles after the block reset.
    bool ref_window   = apb_addr_ >= 0x180 && apb_addr_ <= 0x1bc;
    apb_wait_allowed_ = (ref_window && since_reset_ <= 4) ? 4 : 0;
    apb_phase_        = ApbPhase::ACCESS;
    apb_wait_         = 0;
  }

  if (top_->o_tb_discard) discards_++;

  cop_step(in_reset);

  // Models
  if (input_hook_)
    for (int c = 0; c < core_count_; ++c) input_hook_(c, core_in_[c]);
  for (int c = 0; c < core_count_; ++c) cores_[c]->step(core_in_[c]);
  for (int s = 0; s < 2; ++s) system_[s]->step(sys[s]);
  // A coprocessor steps only out of its reset, so the two of a lock-mode pair
  // make their seeded choices S cycles apart.
  for (int c = 0; c < core_count_; ++c) {
    if (cop_rst_n_[size_t(c)] && !in_reset)
      cop_[size_t(c)]->step(cop_port_[size_t(c)]);
    else
      cop_[size_t(c)]->reset();
  }
}

// ----------------------------------------------------------------------------
// Coprocessor ports
// ----------------------------------------------------------------------------
void Harness::configure_cop(const CopConfig &config) {
  for (int c = 0; c < 3; ++c) {
    cop_[size_t(c)]       = std::make_unique<CopModel>("coprocessor " + std::to_string(c), config);
    record_base_[size_t(c)] = 0;
  }
}


void Harness::cop_fail(const std::string &text) {
  if (cop_reported_) return;
  fail(text);
  cop_reported_ = true;
}

// Requests and results of the cycle, as the ports show them before the
// clock edge
void Harness::cop_step(bool in_reset) {
  if (in_reset) {
    for (int c = 0; c < 3; ++c) {
      cop_[size_t(c)]->reset();
      record_base_[size_t(c)] = cop_[size_t(c)]->record().size();
    }
    for (auto &list : cop_issued_) list.clear();
    cop_check_.reset();
    return;
  }
  // Core 2 and coprocessor 2 ports of the 2-core build stay at 0.
  if (core_count_ == 2) {
    const CopPortReq &p = cop_port_[2];
    bool driven = top_->o_c2_cop_ready || top_->o_c2_cop_rvalid || top_->o_c2_cop_rtag || top_->o_c2_cop_rdata ||
                  top_->o_c2_cop_rerr || p.valid || p.rready || p.req != CopRequest() || cop_rst_n_[2];
    if (driven) cop_fail("a coprocessor output of core 2 is driven in the 2-core build");
  }

  for (int c = 0; c < core_count_; ++c) {
    const CoreIn     &in     = core_in_[c];
    const CoreOut    &driven = core_driven_[c];
    const CoreOut    &own    = cores_[c]->out();
    const CopPortReq &port   = cop_port_[size_t(c)];
    const CopPortRsp &rsp    = cop_driven_[size_t(c)];
    std::string       who    = std::to_string(c);

    // Port rules of every cycle
    if (cop_rst_n_[size_t(c)] != in.rst_n)
      cop_fail("o_cp" + who + "_rst_n differs from o_c" + who + "_rst_n");
    if (in.cop_ready && (!in.rst_n || in.halt_req))
      cop_fail("core " + who + " got a coprocessor request ready with " +
               (in.rst_n ? "its halt request high" : "its reset asserted"));
    if (in.cop_rvalid && !in.rst_n) cop_fail("core " + who + " was presented a coprocessor result in reset");
    if (!in.cop_rvalid && in.cop_result != CopResult())
      cop_fail("core " + who + " sees a coprocessor result payload with the valid low");
    if (!port.valid && port.req != CopRequest())
      cop_fail("coprocessor " + who + " sees a request payload with the valid low");
    if (!cop_rst_n_[size_t(c)] && port.valid) cop_fail("coprocessor " + who + " is presented a request in reset");

    if (!in.rst_n || !cop_rst_n_[size_t(c)]) {
      cop_check_.core_reset(c);
      continue;
    }
    if (driven.cop_valid && in.cop_ready) cop_check_.core_request(c, driven.cop, cycle_);
    if (port.valid && rsp.ready) cop_check_.cop_request(c, port.req, cycle_);
    if (rsp.rvalid && port.rready) cop_check_.cop_result(c, rsp.result, cycle_);
    if (own.cop_rready && in.cop_rvalid) cop_check_.core_result(c, in.cop_result, cycle_);
    if (own.cop_valid && in.cop_ready) {
      cop_check_.core_issue(c, own.cop, cycle_);
      cop_issued_[size_t(c)].push_back(own.cop);
    }
  }
}

// ----------------------------------------------------------------------------
// Three cores
// ----------------------------------------------------------------------------
// The capture is formed from the cores that are not set aside, so a masked
// core's save stream is not taken as the checkpoint.
int Harness::capture_source() const {
  if (core_count_ != 3) return capture_core_;
  uint8_t excluded = core_mask_ | core_hold_;
  if (!(excluded >> capture_core_ & 1)) return capture_core_;
  for (int c = 0; c < 3; ++c)
    if (!(excluded >> c & 1)) return c;
  return capture_core_;
}

// In lock mode with no core set aside the capture takes the bitwise majority
// of the three save words, so a state flip in one core that the save stream
// carries is outvoted. A lock entry takes the chosen core's state.
uint64_t Harness::capture_word() const {
  uint64_t word = core_driven_[capture_source()].save_data;
  if (core_count_ != 3 || split_ || capture_core_ != 0 || ((core_mask_ | core_hold_) & 7)) return word;
  uint64_t a = core_driven_[0].save_data, b = core_driven_[1].save_data, c = core_driven_[2].save_data;
  return (a & b) | (a & c) | (b & c);
}

// Every core gets the same readies, so each transfer is recorded once with
// the bitwise majority of the three cores' values, for both records.
void Harness::release_triple(const std::array<AxiReq, 2> &sys) {
  int lead = -1;
  for (int c = 0; c < 3 && lead < 0; ++c)
    if (core_in_[c].rst_n && !(core_hold_ >> c & 1)) lead = c;
  if (lead >= 0) {
    CoreOut voted    = core_driven_[0];
    const CoreOut &a = core_driven_[0], &b = core_driven_[1], &c = core_driven_[2];
    auto bit = [](bool x, bool y, bool z) { return (x && y) || (x && z) || (y && z); };
    auto ax  = [](const AxiAx &x, const AxiAx &y, const AxiAx &z) {
      auto m = [](uint64_t p, uint64_t q, uint64_t r) { return (p & q) | (p & r) | (q & r); };
      AxiAx v;
      v.id    = uint8_t(m(x.id, y.id, z.id));
      v.addr  = m(x.addr, y.addr, z.addr);
      v.len   = uint8_t(m(x.len, y.len, z.len));
      v.size  = uint8_t(m(x.size, y.size, z.size));
      v.burst = uint8_t(m(x.burst, y.burst, z.burst));
      v.lock  = uint8_t(m(x.lock, y.lock, z.lock));
      v.cache = uint8_t(m(x.cache, y.cache, z.cache));
      v.prot  = uint8_t(m(x.prot, y.prot, z.prot));
      v.qos   = uint8_t(m(x.qos, y.qos, z.qos));
      return v;
    };
    voted.aw_valid = bit(a.aw_valid, b.aw_valid, c.aw_valid);
    voted.aw       = ax(a.aw, b.aw, c.aw);
    voted.w_valid  = bit(a.w_valid, b.w_valid, c.w_valid);
    voted.w.data   = (a.w.data & b.w.data) | (a.w.data & c.w.data) | (b.w.data & c.w.data);
    voted.w.strb   = uint8_t((a.w.strb & b.w.strb) | (a.w.strb & c.w.strb) | (b.w.strb & c.w.strb));
    voted.w.last   = bit(a.w.last, b.w.last, c.w.last);
    voted.ar_valid = bit(a.ar_valid, b.ar_valid, c.ar_valid);
    voted.ar       = ax(a.ar, b.ar, c.ar);
    const CoreIn &in = core_in_[lead];
    for (int copy = 0; copy < 2; ++copy) {
      if (voted.aw_valid && in.aw_ready)
        release_.core_aw(copy, voted.aw, cycle_, regs_.in_ni_region(voted.aw.addr));
      if (voted.w_valid && in.w_ready) release_.core_w(copy, voted.w);
      if (voted.ar_valid && in.ar_ready) release_.core_ar(copy, voted.ar, cycle_);
    }
  }
  const AxiRsp &r0 = system_[0]->out();
  if (sys[0].aw_valid && r0.aw_ready) release_.sys_aw(sys[0].aw, cycle_);
  if (sys[0].w_valid && r0.w_ready) release_.sys_w(sys[0].w, cycle_);
  if (sys[0].ar_valid && r0.ar_ready) release_.sys_ar(sys[0].ar, cycle_);
  if (r0.r_valid && sys[0].r_ready && r0.r_last) release_.sys_r_last(r0.r_id);
  if (sys[1].aw_valid || sys[1].w_valid || sys[1].ar_valid) fail("system port 1 presents a request in lock mode");
  if (top_->o_tb_discard) release_.discard();
  if (failstop()) release_.failstop();
}

int Harness::seq_state() const { return top_->o_tb_seq_state; }

// ----------------------------------------------------------------------------
// APB
// ----------------------------------------------------------------------------
static std::string hex(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", v);
  return text;
}

ApbResult Harness::apb_read(uint32_t addr, bool check) {
  apb_phase_ = ApbPhase::SETUP;
  apb_write_ = false;
  apb_addr_  = addr;
  apb_done_  = false;
  while (!apb_done_) cycle();
  ApbResult got;
  got.data   = apb_rdata_;
  got.slverr = apb_slverr_;
  if (check) {
    ApbResult want = regs_.read(addr);
    if (want.checked && (want.slverr != got.slverr || ((want.data ^ got.data) & want.mask)))
      fail("APB read " + hex(addr) + " gave " + hex(got.data) + (got.slverr ? " PSLVERR" : "") +
           ", expected " + hex(want.data) + (want.slverr ? " PSLVERR" : "") + " under mask " + hex(want.mask));
  }
  return got;
}

ApbResult Harness::apb_write(uint32_t addr, uint32_t data, uint8_t strb, bool check) {
  ApbResult want = regs_.write(addr, data, strb);
  apb_phase_     = ApbPhase::SETUP;
  apb_write_     = true;
  apb_addr_      = addr;
  apb_wdata_     = data;
  apb_strb_      = strb;
  apb_done_      = false;
  while (!apb_done_) cycle();
  apb_write_ = false;
  ApbResult got;
  got.slverr = apb_slverr_;
  if (check && want.slverr != got.slverr)
    fail("APB write " + hex(addr) + " = " + hex(data) + " strobes " + std::to_string(strb) +
         (got.slverr ? " gave PSLVERR" : " gave no PSLVERR") + ", expected the opposite");
  return got;
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
void Harness::flip_output(int core, int bit, uint64_t at_cycle) { flips_.push_back({core, bit, at_cycle}); }

void Harness::present_tcm(const CoreOut &request, uint64_t from, uint64_t until, uint64_t lag) {
  tcm_override_lag_   = lag;
  tcm_override_       = request;
  tcm_override_from_  = from;
  tcm_override_until_ = until;
}

void Harness::assertions(bool on) { context_->assertOn(on); }

// A force on a build without the stuck points would leave the design
// fault-free, so the test ends at once instead of passing.
void Harness::require_stuck_points(const char *force) {
  if (stuck_points_) return;
  std::printf("FAIL %s needs the harness built with the stuck-fault force points (kind tops)\n", force);
  std::fflush(stdout);
  std::exit(1);
}

void Harness::force_alarm(int copy, bool enable, uint8_t value) {
  require_stuck_points("force_alarm");
  if (enable) assertions(false);
  if (enable) release_.mismatch(cycle_);
  alarm_force_ = uint8_t((alarm_force_ & ~(1u << copy)) | (enable ? 1u << copy : 0));
  alarm_value_ = uint8_t((alarm_value_ & ~(3u << (2 * copy))) | (value & 3u) << (2 * copy));
}

void Harness::force_open(int copy, bool enable, bool value) {
  require_stuck_points("force_open");
  if (enable) assertions(false);
  open_force_ = uint8_t((open_force_ & ~(1u << copy)) | (enable ? 1u << copy : 0));
  open_value_ = uint8_t((open_value_ & ~(1u << copy)) | (value ? 1u << copy : 0));
}

void Harness::force_seq_reset(int copy, bool enable, bool value) {
  require_stuck_points("force_seq_reset");
  if (enable) assertions(false);
  seq_force_ = uint8_t((seq_force_ & ~(1u << copy)) | (enable ? 1u << copy : 0));
  seq_value_ = uint8_t((seq_value_ & ~(1u << copy)) | (value ? 1u << copy : 0));
}

void Harness::force_tcm(int path, bool enable, bool value, bool partial_only) {
  require_stuck_points("force_tcm");
  if (enable) assertions(false);
  if (enable) release_.mismatch(cycle_);
  tcm_force_   = uint8_t((tcm_force_ & ~(1u << path)) | (enable ? 1u << path : 0));
  tcm_value_   = value;
  tcm_partial_ = partial_only;
}

void Harness::ext_alarm(int pair, int t, int f) {
  alarm_t_ = (alarm_t_ & ~(1u << pair)) | (uint32_t(t & 1) << pair);
  alarm_f_ = (alarm_f_ & ~(1u << pair)) | (uint32_t(f & 1) << pair);
}

// ----------------------------------------------------------------------------
// Observation
// ----------------------------------------------------------------------------
bool Harness::failstop() const { return top_->o_tb_failstop != 0; }
bool Harness::fence_open() const { return top_->o_tb_open == 3; }
bool Harness::irq() const { return top_->o_irq; }
bool Harness::nmi() const { return top_->o_nmi; }
bool Harness::in_selftest() const { return top_->o_tb_test_busy; }

bool Harness::system_r_waiting(int port) const { return system_[port]->out().r_valid; }

bool Harness::system_write_stalled() const {
  return (top_->o_s0_awvalid && !system_[0]->out().aw_ready) || (top_->o_s0_wvalid && !system_[0]->out().w_ready);
}

bool Harness::pins_toggling(uint64_t window) {
  if (pin_history_.size() < window + 1) return false;
  for (size_t i = pin_history_.size() - window; i < pin_history_.size(); ++i) {
    uint8_t now = pin_history_[i], before = pin_history_[i - 1];
    if ((now ^ before) != 3 || (now != 1 && now != 2)) return false;
  }
  return true;
}

uint64_t Harness::fault_status() {
  uint64_t lo = apb_read(reg::FCU_STATUS_LO, false).data;
  uint64_t hi = apb_read(reg::FCU_STATUS_HI, false).data;
  return lo | hi << 32;
}

// ----------------------------------------------------------------------------
// End of test
// ----------------------------------------------------------------------------
void Harness::collect_errors() {
  if (core_count_ == 3)
    for (const auto &e : cores_[2]->errors()) fail("core model 2: " + e);
  for (int c = 0; c < 2; ++c) {
    for (const auto &e : cores_[c]->errors()) fail("core model " + std::to_string(c) + ": " + e);
    for (const auto &e : core_monitor_[c]->errors()) fail(e);
    for (const auto &e : system_monitor_[c]->errors()) fail(e);
    for (const auto &e : system_[c]->errors()) fail(e);
    for (const auto &e : stream_monitor_[c]->errors()) fail(e);
    for (const auto &e : stream_monitor_[c + 2]->errors()) fail(e);
  }
  for (const auto &e : release_.errors()) fail("release: " + e);
  for (int c = 0; c < 3; ++c)
    for (const auto &e : cop_[size_t(c)]->errors()) fail(e);
  for (const auto &e : cop_check_.errors()) fail("coprocessor: " + e);
  for (const auto &e : lines_.errors()) fail("lines: " + e);
}

void Harness::check_no_corruption() { collect_errors(); }

// Core 1's split-mode traffic goes to its own space. Lock entry starts the
// compared records again from the state that both cores restore.
void Harness::set_split(bool split) {
  split_       = split;
  split_entry_ = false;
  if (!split) release_.resync();
}

// Models a SoC that restores its memories with the block, so that a rerun of
// the program from its start reads the same data as the reference.
void Harness::reset_system_space() {
  space_.memory.clear();
  space_.device.clear();
  space_.ni_log.clear();
  for (int c = 0; c < 2; ++c) system_[c]->reset();
}

void Harness::finish(const Expected &expected, bool expect_clean) {
  // A hang is reported once the reference core's program counter stays put
  // for PROGRESS_LIMIT cycles, long before the overall limit.
  constexpr uint64_t PROGRESS_LIMIT = 100000;
  const CoreModel &reference = *cores_[reference_core_];
  uint64_t limit       = 40 * expected.cycles + 200000;
  uint64_t last_pc     = reference.pc();
  uint64_t last_change = cycle_;
  bool     stuck       = false;
  run_until([&] {
    if (reference.pc() != last_pc) {
      last_pc     = reference.pc();
      last_change = cycle_;
    } else if (cycle_ - last_change > PROGRESS_LIMIT) {
      stuck = true;
    }
    return stuck || reference.finished();
  }, limit, "the end of the program");
  std::printf("program ended at cycle %llu, reference %llu cycles\n", (unsigned long long)cycle_,
              (unsigned long long)expected.cycles);
  if (stuck) {
    char text[160];
    std::snprintf(text, sizeof text, "core %d made no progress for %llu cycles at pc %llu, cycle %llu",
                  reference_core_, (unsigned long long)PROGRESS_LIMIT, (unsigned long long)last_pc,
                  (unsigned long long)cycle_);
    fail(text);
    return;
  }

  // Close the last epoch so that every held write leaves
  uint64_t before = release_.commits();
  apb_write(reg::CTRL, regs_.value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
  run_until([&] { return release_.commits() > before; }, 20000, "the closing commit");
  run_until([&] { return release_.unreleased() == 0 && system_[0]->idle() && !top_->o_s0_awvalid &&
                          !top_->o_s0_wvalid; },
            20000, "the release drain");
  run_until([&] { return cop_[0]->idle() && cop_[1]->idle() && cop_[2]->idle(); }, 20000, "the coprocessor drain");
  run(200);
  release_.final_check();
  cop_check_.final_check(cycle_);
  // Each coprocessor took exactly the requests of its core.
  if (expect_clean)
    for (int c = 0; c < core_count_; ++c) {
      const auto &record = cop_[size_t(c)]->record();
      const auto &issued = cop_issued_[size_t(c)];
      size_t      base   = std::min(record.size(), record_base_[size_t(c)]);
      size_t      made   = record.size() - base;
      if (made != issued.size())
        fail("coprocessor " + std::to_string(c) + " took " + std::to_string(made) + " requests, core " +
             std::to_string(c) + " made " + std::to_string(issued.size()));
      for (size_t k = 0; k < std::min(made, issued.size()); ++k)
        if (record[base + k].request != issued[k]) {
          fail("coprocessor " + std::to_string(c) + " request " + std::to_string(k) + " was " +
               to_string(record[base + k].request) + ", core " + std::to_string(c) + " made " + to_string(issued[k]));
          break;
        }
    }

  // Data returned to every core load, the TCM read-back included
  size_t missing = 0, wrong = 0;
  for (const auto &l : reference.loads()) {
    auto it = expected.loads.find(l.pc);
    if (it == expected.loads.end()) {
      missing++;
    } else if (it->second != l.value && wrong++ < 4) {
      char text[160];
      std::snprintf(text, sizeof text, "load at pc %llu addr 0x%llx returned 0x%016llx, expected 0x%016llx",
                    (unsigned long long)l.pc, (unsigned long long)l.addr, (unsigned long long)l.value,
                    (unsigned long long)it->second);
      fail(text);
    }
  }
  if (wrong) fail(std::to_string(wrong) + " core loads returned data that differs from the reference");
  if (missing) fail(std::to_string(missing) + " core loads at program counters the reference never ran");
  if (reference.loads().size() < expected.loads.size())
    fail("core " + std::to_string(reference_core_) + " made " + std::to_string(reference.loads().size()) +
         " loads, the reference " + std::to_string(expected.loads.size()));

  // B responses: OKAY from the commit buffer, the device's own for an
  // unbuffered non-idempotent write
  size_t wrong_b = 0;
  for (const auto &wr : reference.write_responses()) {
    Target  t    = decode_target(wr.first);
    uint8_t want = RESP_OKAY;
    if (regs_.in_ni_region(wr.first) && t == Target::SLVERR) want = RESP_SLVERR;
    if (regs_.in_ni_region(wr.first) && t == Target::DECERR) want = RESP_DECERR;
    if (wr.second != want && wrong_b++ < 4) {
      char text[128];
      std::snprintf(text, sizeof text, "B response %u for the write to 0x%llx, expected %u", wr.second,
                    (unsigned long long)wr.first, want);
      fail(text);
    }
  }

  // System images
  auto mem = space_.memory.differences(expected.memory);
  if (!mem.empty()) {
    char text[128];
    std::snprintf(text, sizeof text, "system memory differs at 0x%llx: 0x%016llx, expected 0x%016llx",
                  (unsigned long long)mem[0], (unsigned long long)space_.memory.read(mem[0]),
                  (unsigned long long)expected.memory.read(mem[0]));
    fail(text);
  }
  auto dev = space_.device.differences(expected.device);
  if (!dev.empty()) fail("device registers differ at offset " + std::to_string(dev[0] - DEV_BASE));
  if (space_.ni_log.size() != expected.ni_accesses)
    fail("non-idempotent device saw " + std::to_string(space_.ni_log.size()) + " accesses, expected " +
         std::to_string(expected.ni_accesses));

  // Counters against the observed commits
  uint32_t epochs = apb_read(reg::EPOCH_COUNT, false).data;
  if (epochs != release_.commits())
    fail("EPOCH_COUNT reads " + std::to_string(epochs) + ", " + std::to_string(release_.commits()) +
         " commits were observed");
  if (expect_clean) {
    if (failstop()) fail("fail-stop in a fault-free run");
    uint64_t status = fault_status();
    if (status) {
      char text[96];
      std::snprintf(text, sizeof text, "fault status 0x%016llx in a fault-free run", (unsigned long long)status);
      fail(text);
    }
  }
  collect_errors();
}

}  // namespace hwd
