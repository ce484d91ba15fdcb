// ============================================================================
// tests_retire_split.cpp  Retired core kept off its ports in split mode
// ============================================================================

#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "Vhwd_tb_top__Dpi.h"
#include "harness.h"
#include "secded.h"
#include "svdpi.h"
#include "test_common.h"
#include "tmr_model.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint32_t FAIL_COUNT_2   = 255u << 8 | 2u;
constexpr int      SEQ_RUN        = 10;
constexpr uint64_t FAULT_ADDR_BIT = 1ull << 36;
constexpr uint64_t STUCK_WRITE    = MEM_BASE + 0xf8000;
constexpr uint64_t STUCK_READ     = MEM_BASE + 0xf9000;
constexpr uint64_t STUCK_DATA     = 0x5aa5c33cdeadbeefull;
constexpr uint16_t STUCK_WORD     = 5;
constexpr uint16_t PLANTED_WORD   = 6;
constexpr uint64_t PLANTED_DATA   = 0x0123456789abcdefull;
constexpr int      PLANTED_BIT    = 17;
constexpr uint64_t STUCK_AFTER    = 200;
constexpr uint64_t TCM_INIT_DONE  = 2400;
constexpr uint64_t STUCK_CYCLES   = 800;
constexpr int      HALF_WORDS     = 8192;
constexpr int      BANK_ROWS      = 2048;
constexpr int      MACRO_W        = 39;
constexpr uint64_t MACRO_MASK     = (1ull << MACRO_W) - 1;

std::string num(uint64_t value) { return std::to_string(value); }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

// ----------------------------------------------------------------------------
// TCM back door
// ----------------------------------------------------------------------------
// Raw macro words of one physical word, column 0 and column 1
struct Raw {
  uint64_t low  = 0;
  uint64_t high = 0;
  bool operator==(const Raw &o) const { return low == o.low && high == o.high; }
  bool operator!=(const Raw &o) const { return !(*this == o); }
};

class TcmBackdoor {
 public:
  explicit TcmBackdoor(Harness &h) : h_(h) {}

  Raw peek(int half, uint16_t word) {
    long long low = 0, high = 0;
    if (!scope() || !tb_tcm_peek(bank(half, word), row(word), &low, &high)) {
      fail_once("the TCM peek point is not available");
      return {};
    }
    return {uint64_t(low) & MACRO_MASK, uint64_t(high) & MACRO_MASK};
  }

  // Clean code word of the data, with one data bit inverted when bad_bit >= 0
  void store(int half, uint16_t word, uint64_t data, int bad_bit) {
    uint64_t physical = uint64_t(word & (HALF_WORDS - 1)) | uint64_t(half) << 13;
    uint8_t  check    = secded_check(data, physical);
    if (bad_bit >= 0) data ^= 1ull << bad_bit;
    Raw want{data & MACRO_MASK, (data >> MACRO_W | uint64_t(check) << (64 - MACRO_W)) & MACRO_MASK};
    Raw now = peek(half, word);
    if (!scope() || !tb_tcm_flip(bank(half, word), row(word), (long long)(now.low ^ want.low),
                                 (long long)(now.high ^ want.high)))
      fail_once("the TCM flip point is not available");
  }

  std::vector<Raw> half(int which) {
    std::vector<Raw> words(HALF_WORDS);
    for (int w = 0; w < HALF_WORDS; ++w) words[size_t(w)] = peek(which, uint16_t(w));
    return words;
  }

 private:
  static int bank(int half, uint16_t word) { return half * 4 + (word & 3); }
  static int row(uint16_t word) { return word >> 2 & (BANK_ROWS - 1); }

  bool scope() {
    svScope s = svGetScopeFromName("TOP.hwd_tb_top");
    if (s) svSetScope(s);
    return s != nullptr;
  }

  void fail_once(const std::string &text) {
    if (!failed_) h_.fail(text);
    failed_ = true;
  }

  Harness &h_;
  bool     failed_ = false;
};

// ----------------------------------------------------------------------------
// TCM traffic of a running core, driven in place of the program's
// ----------------------------------------------------------------------------
struct TcmStep {
  bool     write = false;
  uint16_t word  = 0;
  uint64_t data  = 0;
};

class TcmExercise {
 public:
  void start(const std::vector<TcmStep> &steps, const std::vector<int> &cores) {
    steps_   = steps;
    cores_   = cores;
    next_    = 0;
    pending_ = false;
  }
  bool done() const { return next_ >= steps_.size() && !pending_; }
  uint64_t reads() const { return reads_; }

  void drive(int core, CoreOut &out) const {
    if (next_ >= steps_.size()) return;
    bool driven = false;
    for (int c : cores_) driven = driven || c == core;
    if (!driven) return;
    const TcmStep &step = steps_[next_];
    out.tcm_req   = true;
    out.tcm_we    = step.write;
    out.tcm_addr  = step.word;
    out.tcm_wdata = step.write ? step.data : 0;
    out.tcm_wstrb = step.write ? 0xff : 0;
  }

  // Read data arrives in the cycle after the accepted read.
  void observe(Harness &h) {
    if (cores_.empty()) return;
    int           lead = cores_.front();
    const CoreIn &in   = h.core_in(lead);
    if (pending_) {
      pending_ = false;
      reads_++;
      if ((in.tcm_rdata != read_.data || in.tcm_err) && error.empty())
        error = "core " + num(lead) + " read TCM word " + hex(read_.word) + " as " + hex(in.tcm_rdata) +
                (in.tcm_err ? " with the error flag" : "") + " at cycle " + num(h.now()) + ", expected " +
                hex(read_.data);
    }
    if (next_ < steps_.size() && h.core_driven(lead).tcm_req && in.tcm_ready) {
      if (!steps_[next_].write) {
        pending_ = true;
        read_    = steps_[next_];
      }
      next_++;
    }
  }

  std::string error;

 private:
  std::vector<TcmStep> steps_;
  std::vector<int>     cores_;
  size_t   next_    = 0;
  bool     pending_ = false;
  TcmStep  read_;
  uint64_t reads_ = 0;
};

// ----------------------------------------------------------------------------
// Outputs of the retired core
// ----------------------------------------------------------------------------
enum class Stuck { AXI, TCM, RANDOM };

// Permanent faults that retire the core, each on every transfer of its kind
enum Fault { FAULT_AR, FAULT_AW, FAULT_W, FAULT_TCM, FAULTS };

std::string fault_name(int fault, int bit) {
  static const char *names[FAULTS] = {"ARADDR bit 36", "AWADDR bit 36", "WDATA bit ", "TCM write data bit "};
  return names[fault] + (fault == FAULT_W || fault == FAULT_TCM ? std::to_string(bit) : std::string());
}

// Each channel is idle, stuck at one payload with its valid high, or given
// fresh random values in every cycle, chosen again at random intervals.
class Garbage {
 public:
  explicit Garbage(uint64_t seed) : rng_(seed ^ 0x9a4ba9eull) {}

  void apply(CoreOut &out, uint64_t cycle) {
    if (cycle >= until_) pick(cycle);
    for (int ch = 0; ch < CHANNELS; ++ch) {
      if (mode_[size_t(ch)] == STUCK) copy(out, held_, ch);
      if (mode_[size_t(ch)] != NOISE) continue;
      CoreOut fresh;
      fill(fresh, ch, true);
      copy(out, fresh, ch);
    }
  }

  std::string modes() const {
    static const char *channel[CHANNELS] = {"AW", "W", "B", "AR", "R", "TCM", "COP", "SAVE", "CTRL"};
    static const char *mode[3]           = {"idle", "stuck", "noise"};
    std::string text;
    for (int ch = 0; ch < CHANNELS; ++ch)
      text += std::string(ch ? " " : "") + channel[ch] + " " + mode[mode_[size_t(ch)]];
    return text;
  }

 private:
  enum Mode { IDLE, STUCK, NOISE };
  enum Channel { AW, W, B, AR, R, TCM, COP, SAVE, CONTROL, CHANNELS };

  void pick(uint64_t cycle) {
    for (int ch = 0; ch < CHANNELS; ++ch) {
      uint32_t r         = rng_.below(8);
      mode_[size_t(ch)] = r < 2 ? IDLE : r < 5 ? STUCK : NOISE;
      fill(held_, ch, false);
    }
    until_ = cycle + 32 + rng_.below(224);
  }

  AxiAx address() {
    AxiAx    ax;
    uint64_t r = rng_.next();
    switch (r & 3) {
      case 0: ax.addr = MEM_BASE + rng_.next() % (MEM_SIZE / 8) * 8; break;
      case 1: ax.addr = DEV_BASE + rng_.next() % (DEV_SIZE / 8) * 8; break;
      case 2: ax.addr = NIDEV_BASE + rng_.next() % (NIDEV_SIZE / 8) * 8; break;
      default: ax.addr = rng_.next() & 0xffffffffffull; break;
    }
    ax.id    = uint8_t(r >> 2 & 15);
    ax.len   = uint8_t(r >> 6 & 15);
    ax.size  = uint8_t(r >> 10 & 3);
    ax.burst = uint8_t(r >> 12 & 3);
    ax.lock  = uint8_t(r >> 14 & 1);
    ax.cache = uint8_t(r >> 15 & 15);
    ax.prot  = uint8_t(r >> 19 & 7);
    ax.qos   = uint8_t(r >> 22 & 15);
    return ax;
  }

  // Stuck payloads keep their valid high, noise draws it as well.
  void fill(CoreOut &o, int ch, bool noise) {
    auto valid = [&] { return !noise || rng_.chance(0.5); };
    switch (ch) {
      case AW:
        o.aw       = address();
        o.aw_valid = valid();
        break;
      case W:
        o.w.data  = rng_.next();
        o.w.strb  = uint8_t(rng_.next());
        o.w.last  = rng_.chance(0.5);
        o.w_valid = valid();
        break;
      case B: o.b_ready = valid(); break;
      case AR:
        o.ar       = address();
        o.ar_valid = valid();
        break;
      case R: o.r_ready = valid(); break;
      case TCM:
        o.tcm_req   = valid();
        o.tcm_we    = rng_.chance(0.5);
        o.tcm_addr  = uint16_t(rng_.next() & (2 * HALF_WORDS - 1));
        o.tcm_wdata = rng_.next();
        o.tcm_wstrb = uint8_t(rng_.next());
        break;
      case COP:
        o.cop_valid  = valid();
        o.cop.op     = uint8_t(rng_.next());
        o.cop.tag    = uint8_t(rng_.below(COP_TAGS));
        o.cop.src_a  = rng_.next();
        o.cop.src_b  = rng_.next();
        o.cop_rready = valid();
        break;
      case SAVE:
        o.save_valid = valid();
        o.save_data  = rng_.next();
        o.save_last  = rng_.chance(0.1);
        break;
      default:
        o.halted     = valid();
        o.rest_ready = valid();
        break;
    }
  }

  static void copy(CoreOut &to, const CoreOut &from, int ch) {
    switch (ch) {
      case AW:
        to.aw       = from.aw;
        to.aw_valid = from.aw_valid;
        break;
      case W:
        to.w       = from.w;
        to.w_valid = from.w_valid;
        break;
      case B: to.b_ready = from.b_ready; break;
      case AR:
        to.ar       = from.ar;
        to.ar_valid = from.ar_valid;
        break;
      case R: to.r_ready = from.r_ready; break;
      case TCM:
        to.tcm_req   = from.tcm_req;
        to.tcm_we    = from.tcm_we;
        to.tcm_addr  = from.tcm_addr;
        to.tcm_wdata = from.tcm_wdata;
        to.tcm_wstrb = from.tcm_wstrb;
        break;
      case COP:
        to.cop_valid  = from.cop_valid;
        to.cop        = from.cop;
        to.cop_rready = from.cop_rready;
        break;
      case SAVE:
        to.save_valid = from.save_valid;
        to.save_data  = from.save_data;
        to.save_last  = from.save_last;
        break;
      default:
        to.halted     = from.halted;
        to.rest_ready = from.rest_ready;
        break;
    }
  }

  Random   rng_;
  std::array<Mode, CHANNELS> mode_{};
  CoreOut  held_;
  uint64_t until_ = 0;
};

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
struct Setup {
  int   retired     = 1;
  int   lock_source = 0;
  Stuck stuck       = Stuck::AXI;
  int   fault       = FAULT_AR;
  int   fault_bit   = 0;
};

// Core 1 runs on in split mode with TCM half 1, which holds none of the
// program's words, so a program that core 1 carries keeps to system memory.
ProgramConfig retire_program(const Options &o, int retired) {
  ProgramConfig p;
  p.seed      = o.seed;
  p.ops       = o.cycles ? uint32_t(o.cycles) : 450;
  p.load_pm   = 300;
  p.store_pm  = 150;
  p.device_pm = 10;
  p.tcm_16ths = 8;
  if (retired == 0) {
    p.tcm_16ths = 0;
    p.init_tcm  = false;
    p.readback  = false;
  }
  return p;
}

// ----------------------------------------------------------------------------
// Rig
// ----------------------------------------------------------------------------
class RetireRig {
 public:
  RetireRig(const Options &o, const Setup &s, int argc, char **argv, Failures &failures)
      : setup(s),
        program(retire_program(o, s.retired)),
        expected(reference_run(program, failures)),
        h(o, program, default_system(o), argc, argv),
        running(1 - s.retired),
        tcm(h),
        garbage(o.seed) {
    h.set_output_hook([this](int core, CoreOut &out) { hook(core, out); });
    h.set_tcm_driver([this](int core, CoreOut &out) { exercise.drive(core, out); });
    h.set_observer([this] { observe(); });
    h.set_reference_core(running);
  }

  void run() {
    if (!start() || !retire() || !exit_lock()) return;
    split_phase();
    if (h.failed() || !enter_lock()) return;
    lock_phase();
    end();
  }

  Setup         setup;
  ProgramConfig program;
  Expected      expected;
  Harness       h;

 private:
  // Start-up of three cores
  bool start() {
    if (h.core_count() != 3) {
      h.fail("the harness was built with " + num(h.core_count()) + " cores, the test needs 3");
      return false;
    }
    power_up(h);
    bool up = h.run_until([&] { return h.fence_open() && h.core(0).pc() && h.core(1).pc() && h.core(2).pc(); },
                          4000, "start-up of three cores with the fence open");
    // Rollbacks are counted from here, because the start-up restore shows as
    // a discard.
    discards = h.discards();
    return up;
  }

  // Permanent fault up to the retirement
  bool retire() {
    // The fault starts once the TCM initialization has written every word,
    // so that the halves hold their final contents from t0 on.
    h.apb_write(reg::FAULT_POLICY, FAIL_COUNT_2);
    uint64_t from = TCM_INIT_DONE + h.options.seed % 200;
    if (h.now() < from) h.run(from - h.now());
    h.release().mismatch(h.now());
    faulty = true;
    bool retired_seen = h.run_until(
        [&] { return h.now() % 64 == 0 && (read_reg(h, reg::CORE_STATUS) >> reg::CORE_STATUS_RETIRED_SHIFT & 7); },
        20000, "the retirement of core " + num(setup.retired));
    if (!retired_seen) return false;
    retired_at      = h.now();
    uint32_t status = read_reg(h, reg::CORE_STATUS);
    uint32_t resync = read_reg(h, reg::RESYNC_COUNT);
    std::printf("core %d retired by its %s at cycle %llu: CORE_STATUS %s, RESYNC_COUNT %u\n", setup.retired,
                fault_name(setup.fault, setup.fault_bit).c_str(), (unsigned long long)retired_at, hex(status).c_str(), resync);
    if ((status >> reg::CORE_STATUS_RETIRED_SHIFT & 7) != 1u << setup.retired)
      h.fail("CORE_STATUS " + hex(status) + ", expected core " + num(setup.retired) + " retired alone");
    if (resync != 1) h.fail("RESYNC_COUNT " + num(resync) + " before the retirement, expected 1");
    if (!(h.fault_status() >> (SRC_RETIRE0 + setup.retired) & 1)) h.fail("RETIRE bit of the faulty core not set");
    if (h.core_in(setup.retired).rst_n) h.fail("the retired core is out of reset");
    if (h.failed()) return false;
    watch_reset = true;
    return h.run_until([&] { return h.seq_state() == SEQ_RUN && h.fence_open(); }, 4000,
                       "the pair running after the retirement");
  }

  // Lock exit while the pair runs
  bool exit_lock() {
    uint32_t ctrl = h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ;
    // The planted word must stay as planted, so the scrubber is stopped.
    if (setup.stuck == Stuck::TCM) ctrl &= ~reg::CTRL_SCRUB_EN;
    h.expect_split_entry();
    h.apb_write(reg::CTRL, ctrl);
    if (!h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 10000, "split mode")) return false;
    h.set_split(true);
    split_at   = h.now();
    watch_port = true;
    if (!h.run_until([&] { return !h.core(running).halted() && !h.core(running).in_reset(); }, 4000,
                     "core " + num(running) + " running in split mode"))
      return false;
    exit_at = h.now();
    if (h.core_in(2).rst_n) h.fail("core 2 out of reset in split mode");
    return !h.failed();
  }

  // Stuck outputs from t0 = exit + 200
  void split_phase() {
    if (setup.stuck == Stuck::TCM) h.apb_write(reg::FCU_STATUS_LO, 1u << SRC_TCM_CE);
    h.run(exit_at + STUCK_AFTER - h.now());
    t0 = h.now();

    // Memory of the retired core's port, and both TCM halves
    port_memory = setup.retired ? h.split_space().memory : h.space().memory;
    if (setup.stuck == Stuck::TCM) tcm.store(setup.retired, PLANTED_WORD, PLANTED_DATA, PLANTED_BIT);
    own_half   = tcm.half(setup.retired);
    other_half = tcm.half(running);
    if (setup.retired == 0) exercise.start(exercise_steps(true), {1});
    stuck = true;
    std::printf("split mode seen at cycle %llu, core %d resumed at %llu, stuck outputs from t0 = %llu\n",
                (unsigned long long)split_at, running, (unsigned long long)exit_at, (unsigned long long)t0);

    h.run(STUCK_CYCLES / 2);
    tcm_read = true;
    if (setup.retired == 0) {
      if (!exercise.done()) h.fail("core 1's TCM writes in split mode did not finish");
      exercise.start(exercise_steps(false), {1});
    }
    h.run(STUCK_CYCLES / 2);
    if (setup.retired == 0) {
      if (!exercise.done()) h.fail("core 1's TCM reads in split mode did not finish");
      if (!exercise.error.empty()) h.fail(exercise.error);
    }
    if (setup.stuck == Stuck::RANDOM) std::printf("last channel modes: %s\n", garbage.modes().c_str());
    check_split(h.now());
  }

  // Lock entry with CTRL.LOCK_SRC of the setup
  bool enter_lock() {
    uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
    if (setup.lock_source) ctrl |= reg::CTRL_LOCK_SRC;
    h.set_capture_core(running);
    h.apb_write(reg::CTRL, ctrl);
    if (!h.run_until([&] { return h.core(running).in_reset(); }, 10000, "the lock-entry reset")) return false;
    watch_port = false;
    check_port_memory("the lock entry");
    if (setup.retired == 0) h.take_split_space();
    h.set_split(false);
    if (!h.run_until(
            [&] {
              return h.fence_open() && !h.core(running).in_reset() && !h.core(running).halted() &&
                     !h.core(2).in_reset() && !h.core(2).halted();
            },
            10000, "cores " + num(running) + " and 2 running in lock mode"))
      return false;
    locked_at = h.now();
    pair      = true;
    std::printf("lock entry with LOCK_SRC %d: cores %d and 2 running from cycle %llu\n", setup.lock_source, running,
                (unsigned long long)locked_at);
    if (read_reg(h, reg::STATUS) & reg::STATUS_MODE) h.fail("STATUS.MODE still split after the lock entry");
    return true;
  }

  // Core 1's split-mode TCM words, read in lock mode from the pair, show
  // that the entry mapped core 1's half to the low addresses.
  void lock_phase() {
    if (setup.retired != 0) return;
    uint64_t before = exercise.reads();
    exercise.start(exercise_steps(false), {1, 2});
    h.run_until([&] { return exercise.done(); }, 4000, "the pair's TCM reads in lock mode");
    if (!exercise.error.empty()) h.fail(exercise.error);
    std::printf("%llu TCM reads of core 1's split-mode words in lock mode\n",
                (unsigned long long)(exercise.reads() - before));
  }

  void end() {
    h.finish(expected, false);
    if (h.failstop()) h.fail("fail-stop in a run with one retired core");
    if (h.discards() != discards)
      h.fail(num(h.discards() - discards) + " rollbacks in a run with one faulty core");
    uint32_t status = read_reg(h, reg::CORE_STATUS);
    if ((status >> reg::CORE_STATUS_RETIRED_SHIFT & 7) != 1u << setup.retired)
      h.fail("CORE_STATUS " + hex(status) + " at the end, expected core " + num(setup.retired) + " retired");
    if (read_reg(h, reg::RESYNC_COUNT) != 1) h.fail("RESYNC_COUNT not 1 at the end");
    if (read_reg(h, reg::RECOVERY_COUNT) != 0) h.fail("RECOVERY_COUNT not 0 at the end");
    uint64_t faults = h.fault_status();
    if (!(faults >> (SRC_MINOR0 + setup.retired) & 1)) h.fail("MINOR bit of the retired core not set");
    if (faults & (1ull << SRC_CMP0 | 1ull << SRC_CMP1)) h.fail("CMP0 or CMP1 raised with one faulty core");
    check_halves("the end of the run");
    if (parted) h.fail("cores " + num(running) + " and 2 parted at cycle " + num(parted) + " in lock mode");
    std::printf("cores %d and 2 together in lock mode from cycle %llu to %llu\n", running,
                (unsigned long long)locked_at, (unsigned long long)h.now());
  }

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  void check_split(uint64_t until) {
    std::printf("stuck outputs for %llu cycles: port %d valid in %llu cycles, TCM ready to core %d in %llu\n",
                (unsigned long long)(until - t0), setup.retired, (unsigned long long)port_valid, setup.retired,
                (unsigned long long)tcm_ready);
    check_halves("the end of split mode (t0 + " + num(until - t0) + ")");
    if (setup.stuck == Stuck::TCM) {
      if (h.fault_status() >> SRC_TCM_CE & 1)
        h.fail("TCM_CE raised while the retired core presented a read of a word with one bad bit");
      tcm.store(setup.retired, PLANTED_WORD, PLANTED_DATA, -1);
      own_half = tcm.half(setup.retired);
    }
  }

  void check_port_memory(const std::string &when) {
    const MemoryImage &now = setup.retired ? h.split_space().memory : h.space().memory;
    auto               changed = now.differences(port_memory);
    if (!changed.empty())
      h.fail("memory behind system port " + num(setup.retired) + " changed at " + hex(changed[0]) + " to " +
             hex(now.read(changed[0])) + " between t0 and " + when + " (" + num(changed.size()) + " words)");
  }

  // The retired core's half must be unchanged, and the running core's half
  // outside the words that the running core writes.
  void check_halves(const std::string &when) {
    std::vector<Raw> own   = tcm.half(setup.retired);
    std::vector<Raw> other = tcm.half(running);
    for (int w = 0; w < HALF_WORDS; ++w)
      if (own[size_t(w)] != own_half[size_t(w)]) {
        h.fail("TCM half " + num(setup.retired) + " of the retired core changed at word " + hex(uint64_t(w)) +
               " between t0 and " + when + ": column 0 " + hex(own[size_t(w)].low) + " column 1 " +
               hex(own[size_t(w)].high) + ", was " + hex(own_half[size_t(w)].low) + " " +
               hex(own_half[size_t(w)].high));
        break;
      }
    for (int w = 0; w < HALF_WORDS; ++w)
      if (!written_by_running(uint16_t(w)) && other[size_t(w)] != other_half[size_t(w)]) {
        h.fail("TCM half " + num(running) + " changed at word " + hex(uint64_t(w)) + ", which core " +
               num(running) + " never writes, between t0 and " + when);
        break;
      }
  }

  bool written_by_running(uint16_t word) const {
    if (setup.retired == 0) {
      for (const TcmStep &s : exercise_steps(true))
        if (s.word == word) return true;
      return false;
    }
    return word < program.cold_words || (word >= IRQ_TCM_BASE && word < IRQ_TCM_BASE + NUM_IRQ);
  }

  // The words of the retired core's stuck requests and one word per bank
  std::vector<TcmStep> exercise_steps(bool write) const {
    static const uint16_t words[] = {STUCK_WORD, PLANTED_WORD, 0x0100, 0x0101, 0x0102, 0x0103, 0x1ffc, 0x1fff};
    std::vector<TcmStep> steps;
    for (uint16_t w : words) {
      TcmStep s;
      s.write = write;
      s.word  = w;
      s.data  = mix64(h.options.seed * 0x100000001b3ull ^ w);
      steps.push_back(s);
    }
    return steps;
  }

  // --------------------------------------------------------------------------
  // Outputs of the retired core
  // --------------------------------------------------------------------------
  void hook(int core, CoreOut &out) {
    if (core != setup.retired) return;
    if (!stuck) {
      if (faulty) permanent_fault(out);
      return;
    }
    switch (setup.stuck) {
      case Stuck::AXI: stuck_axi(out); break;
      case Stuck::TCM: stuck_tcm(out); break;
      case Stuck::RANDOM: garbage.apply(out, h.now()); break;
    }
  }

  void permanent_fault(CoreOut &out) const {
    switch (setup.fault) {
      case FAULT_AR:
        if (out.ar_valid) out.ar.addr ^= FAULT_ADDR_BIT;
        break;
      case FAULT_AW:
        if (out.aw_valid) out.aw.addr ^= FAULT_ADDR_BIT;
        break;
      case FAULT_W:
        if (out.w_valid) out.w.data ^= 1ull << setup.fault_bit;
        break;
      default:
        if (out.tcm_req && out.tcm_we) out.tcm_wdata ^= 1ull << setup.fault_bit;
        break;
    }
  }

  static void stuck_axi(CoreOut &out) {
    out.aw_valid = true;
    out.aw       = AxiAx();
    out.aw.id    = 3;
    out.aw.addr  = STUCK_WRITE;
    out.w_valid  = true;
    out.w.data   = STUCK_DATA;
    out.w.strb   = 0xff;
    out.w.last   = true;
    out.ar_valid = true;
    out.ar       = AxiAx();
    out.ar.id    = 5;
    out.ar.addr  = STUCK_READ;
    out.b_ready  = true;
    out.r_ready  = true;
  }

  // A write of the stuck word, then a read of the planted word
  void stuck_tcm(CoreOut &out) const {
    out.tcm_req   = true;
    out.tcm_we    = !tcm_read;
    out.tcm_addr  = tcm_read ? PLANTED_WORD : STUCK_WORD;
    out.tcm_wdata = STUCK_DATA;
    out.tcm_wstrb = 0xff;
  }

  // --------------------------------------------------------------------------
  // Every cycle
  // --------------------------------------------------------------------------
  void observe() {
    exercise.observe(h);
    int           r  = setup.retired;
    const CoreIn &in = h.core_in(r);
    if (watch_reset && in.rst_n && !released++) h.fail("retired core " + num(r) + " out of reset");
    if (watch_reset && !in.rst_n && (in.b_valid || in.r_valid || in.rest_valid) && !given++)
      h.fail("retired core " + num(r) + " given a B, R or restore valid in reset");

    if (watch_port) {
      const AxiReq &req = h.system_request(r);
      if (req.aw_valid || req.w_valid || req.ar_valid) {
        if (!port_valid) {
          std::string what = std::string(req.aw_valid ? " AWVALID" : "") + (req.w_valid ? " WVALID" : "") +
                             (req.ar_valid ? " ARVALID" : "");
          std::string at = stuck ? " (t0 + " + num(h.now() - 1 - t0) + ")" : "";
          h.fail("system port " + num(r) + " presents" + what + " in cycle " + num(h.now() - 1) + at +
                 " in split mode with core " + num(r) + " retired" +
                 (req.aw_valid ? ", AW " + to_string(req.aw) : "") + (req.ar_valid ? ", AR " + to_string(req.ar) : "") +
                 (req.w_valid ? ", W data " + hex(req.w.data) : ""));
        }
        port_valid++;
      }
      if (in.tcm_ready && h.core_driven(r).tcm_req) {
        if (!tcm_ready)
          h.fail("retired core " + num(r) + " given TCM ready in cycle " + num(h.now() - 1) + " of split mode" +
                 (stuck ? " (t0 + " + num(h.now() - 1 - t0) + ")" : ""));
        tcm_ready++;
      }
    }

    if (stuck && setup.stuck == Stuck::TCM && !tcm_read && !written_at) {
      Raw now = tcm.peek(r, STUCK_WORD);
      if (now != own_half[STUCK_WORD]) {
        written_at = h.now() - 1;
        h.fail("TCM word " + hex(STUCK_WORD) + " of half " + num(r) + " changed in cycle " + num(written_at) +
               " (t0 + " + num(written_at - t0) + ") to column 0 " + hex(now.low) + " column 1 " + hex(now.high) +
               ", the stuck write of the retired core");
      }
    }

    if (pair && !parted && !h.core(running).in_reset() && !h.core(2).in_reset() &&
        !same_outputs(h.core_driven(running), h.core_driven(2)))
      parted = h.now();
  }

  int          running;
  TcmBackdoor  tcm;
  TcmExercise  exercise;
  Garbage      garbage;
  MemoryImage  port_memory;
  std::vector<Raw> own_half, other_half;

  bool     faulty      = false;
  bool     stuck       = false;
  bool     tcm_read    = false;
  bool     watch_reset = false;
  bool     watch_port  = false;
  bool     pair        = false;
  uint64_t retired_at  = 0;
  uint64_t split_at    = 0;
  uint64_t exit_at     = 0;
  uint64_t t0          = 0;
  uint64_t locked_at   = 0;
  uint64_t released    = 0;
  uint64_t given       = 0;
  uint64_t port_valid  = 0;
  uint64_t tcm_ready   = 0;
  uint64_t parted      = 0;
  uint64_t discards    = 0;
  uint64_t written_at  = 0;
};

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// --source is the retired core, 0 or 1, and --filter names the core that
// CTRL.LOCK_SRC gives at the lock entry, the retired or the running one.
bool parse(const Options &o, Setup &s, Failures &failures) {
  s.retired = o.source == 0 ? 0 : 1;
  if (o.source != 0 && o.source != 1) failures.push_back("--source must be 0 or 1, the core to retire");
  if (o.filter != "retired" && o.filter != "running")
    failures.push_back("--filter must be retired or running, the core that LOCK_SRC names");
  s.lock_source = o.filter == "retired" ? s.retired : 1 - s.retired;
  return failures.empty();
}

void run_setup(const Options &o, const Setup &s, int argc, char **argv, Failures &failures) {
  RetireRig rig(o, s, argc, argv, failures);
  rig.run();
  rig.h.set_observer({});
  rig.h.check_no_corruption();
  for (const auto &f : rig.h.failures()) failures.push_back(f);
}

void test_retire_split_axi(const Options &o, int argc, char **argv, Failures &failures) {
  Setup s;
  if (!parse(o, s, failures)) return;
  s.stuck = Stuck::AXI;
  run_setup(o, s, argc, argv, failures);
}

void test_retire_split_tcm(const Options &o, int argc, char **argv, Failures &failures) {
  Setup s;
  if (!parse(o, s, failures)) return;
  s.stuck = Stuck::TCM;
  run_setup(o, s, argc, argv, failures);
}

// The permanent fault is drawn from the seed. With core 0 retired the
// program has no TCM traffic, so only core 1 is given a TCM write data fault.
void test_retire_split_random(const Options &o, int argc, char **argv, Failures &failures) {
  Setup s;
  if (!parse(o, s, failures)) return;
  s.stuck     = Stuck::RANDOM;
  Random rng(o.seed);
  s.fault     = int(rng.below(s.retired ? 4 : 3));
  s.fault_bit = int(rng.below(64));
  run_setup(o, s, argc, argv, failures);
}

struct Registrar {
  Registrar() {
    auto &r                 = test_registry();
    r["retire_split_axi"]    = test_retire_split_axi;
    r["retire_split_tcm"]    = test_retire_split_tcm;
    r["retire_split_random"] = test_retire_split_random;
  }
} registrar;

}  // namespace
