// ============================================================================
// tests_post.cpp  TCM repair, raw undo, register copies, readies, hold
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "Vhwd_tb_top__Dpi.h"
#include "harness.h"
#include "svdpi.h"
#include "tcm_image.h"
#include "test_common.h"

// Flips one stored bit of a register field copy once, or its parity with
// index -1. The weak declaration lets the harness link against a testbench
// that does not export it, and then the test that needs it fails.
extern "C" int tb_reg_flip(int copy, int field, int index) __attribute__((weak));

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr int      BANK_ROWS         = 2048;
constexpr int      MACRO_W           = 39;
constexpr uint64_t MACRO_MASK        = (1ull << MACRO_W) - 1;
constexpr uint32_t FAULT_COUNT_SHIFT = 8;
constexpr uint32_t FAULT_COUNT_MASK  = 7;
constexpr uint64_t RECOVERY_LIMIT    = 6000;
// Words outside the program's footprint
constexpr uint16_t FREE_LOW          = 0x1100;
constexpr uint16_t FREE_HIGH         = 0x3fff;
// Output bit of core_out_t by its name
int output_bit(const std::string &name) {
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == name) return bit;
  }
  return -1;
}

// One clean close clears the fault count
constexpr uint32_t POLICY_CLEAR_EACH = 1u << 8 | 4u;

std::string hex(uint64_t value, int digits = 16) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%0*llx", digits, (unsigned long long)value);
  return text;
}

std::string text(const TcmCode &c) { return hex(c.data) + " check " + hex(c.check, 2); }

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  return x ^ (x >> 33);
}

uint16_t pick_word(const Options &o, int salt) {
  uint64_t span = uint64_t(FREE_HIGH - FREE_LOW + 1);
  return uint16_t(FREE_LOW + mix(o.seed * 131 + uint64_t(salt)) % span);
}

int pick(const Options &o, int salt, int range) { return int(mix(o.seed * 977 + uint64_t(salt)) % uint64_t(range)); }

uint64_t two_bits(const Options &o, int salt) {
  int first  = pick(o, salt, 64);
  int second = (first + 1 + pick(o, salt + 1, 63)) % 64;
  return 1ull << first | 1ull << second;
}

std::string status_text(uint64_t status) {
  std::string names;
  for (int s = 0; s < NUM_SRC; ++s)
    if (status >> s & 1) names += std::string(names.empty() ? "" : " ") + source_name(s);
  return hex(status) + (names.empty() ? "" : " (" + names + ")");
}

// ----------------------------------------------------------------------------
// Array access through the testbench
// ----------------------------------------------------------------------------
class TcmArray {
 public:
  explicit TcmArray(Harness &h) : h_(h) {
    scope_ = svGetScopeFromName("TOP.hwd_tb_top");
    if (!scope_) h_.fail("no DPI scope TOP.hwd_tb_top, the TCM cannot be reached");
  }

  TcmCode peek(uint16_t word) {
    long long low = 0, high = 0;
    if (!scope_) return {};
    svSetScope(scope_);
    int bank = (word >> 13 & 1) * 4 + (word & 3);
    if (!tb_tcm_peek(bank, word >> 2 & (BANK_ROWS - 1), &low, &high)) h_.fail("the TCM peek point is not available");
    uint64_t l = uint64_t(low) & MACRO_MASK, hi = uint64_t(high) & MACRO_MASK;
    return {l | hi << MACRO_W, uint8_t(hi >> (64 - MACRO_W))};
  }

  // A flip to an uncorrectable word is announced as a fault, because the
  // fail-stop that can follow zeroes the strobes of a draining burst.
  void flip(uint16_t word, uint64_t data_mask, uint8_t check_mask) {
    if (!scope_) return;
    if (__builtin_popcountll(data_mask) + __builtin_popcount(check_mask) > 1) h_.release().mismatch(h_.now());
    uint64_t low  = data_mask & MACRO_MASK;
    uint64_t high = (data_mask >> MACRO_W | uint64_t(check_mask) << (64 - MACRO_W)) & MACRO_MASK;
    svSetScope(scope_);
    int bank = (word >> 13 & 1) * 4 + (word & 3);
    if (!tb_tcm_flip(bank, word >> 2 & (BANK_ROWS - 1), (long long)low, (long long)high))
      h_.fail("the TCM flip point is not available");
  }

 private:
  Harness &h_;
  svScope scope_ = nullptr;
};

// ----------------------------------------------------------------------------
// Directed TCM accesses, core 1 following core 0 by the skew
// ----------------------------------------------------------------------------
struct Access {
  bool     write = false;
  uint16_t word  = 0;
  uint64_t data  = 0;
  uint8_t  strb  = 0xff;
};

struct ReadResult {
  uint16_t word  = 0;
  uint64_t data  = 0;
  bool     error = false;
  uint64_t cycle = 0;
};

class Ports {
 public:
  explicit Ports(Harness &h) : h_(h) {}
  ~Ports() { h_.set_tcm_driver({}); }

  void start(const std::vector<Access> &accesses) {
    for (int c = 0; c < 2; ++c) {
      Lane &l = lane_[size_t(c)];
      l.queue.assign(accesses.begin(), accesses.end());
      l.reads.clear();
      l.start = h_.now() + (c ? uint64_t(h_.options.skew) : 0);
      l.issued.clear();
    }
    h_.set_tcm_driver([this](int core, CoreOut &out) { drive(core, out); });
  }

  bool access(const std::vector<Access> &accesses, const std::string &what) {
    start(accesses);
    bool done = h_.run_until([&] { return idle() || h_.failstop(); }, 2000, what);
    h_.run(4);
    return done;
  }

  bool idle() const { return lane_[0].idle() && lane_[1].idle(); }
  const std::vector<ReadResult> &reads(int core) const { return lane_[size_t(core)].reads; }
  // Handshake cycles of core 0's accesses
  const std::vector<uint64_t> &issued() const { return lane_[0].issued; }

 private:
  struct Lane {
    std::deque<Access> queue;
    bool     presenting = false;
    bool     read_wait  = false;
    uint16_t read_word  = 0;
    uint64_t start      = 0;
    uint64_t seen       = ~0ull;
    std::vector<ReadResult> reads;
    std::vector<uint64_t> issued;
    bool idle() const { return queue.empty() && !presenting && !read_wait; }
  };

  void observe(int c) {
    Lane &l                = lane_[size_t(c)];
    const RecoveryProbe &p = h_.probe();
    if (p.cycle == l.seen) return;
    l.seen             = p.cycle;
    const CoreIn  &in  = p.core_in[size_t(c)];
    const CoreOut &out = p.core_out[size_t(c)];
    if (l.read_wait) {
      l.read_wait = false;
      l.reads.push_back({l.read_word, in.tcm_rdata, bool(in.tcm_err), p.cycle});
    }
    if (!in.rst_n) {
      l.queue.clear();
      l.presenting = false;
      return;
    }
    if (!l.presenting || !out.tcm_req || !in.tcm_ready) return;
    if (!l.queue.front().write) {
      l.read_wait = true;
      l.read_word = l.queue.front().word;
    }
    l.issued.push_back(p.cycle);
    l.presenting = false;
    l.queue.pop_front();
  }

  void drive(int c, CoreOut &out) {
    if (c == 0) {
      observe(0);
      observe(1);
    }
    Lane &l = lane_[size_t(c)];
    if (h_.now() < l.start) return;
    const RecoveryProbe &p = h_.probe();
    const CoreIn &in       = p.core_in[size_t(c)];
    if (!l.presenting && !l.queue.empty() && in.rst_n && !in.halt_req && !p.core_out[size_t(c)].halted)
      l.presenting = true;
    if (!l.presenting) return;
    const Access &a = l.queue.front();
    out.tcm_req     = true;
    out.tcm_we      = a.write;
    out.tcm_addr    = a.word;
    out.tcm_wdata   = a.write ? a.data : 0;
    out.tcm_wstrb   = a.write ? a.strb : 0;
  }

  Harness &h_;
  std::array<Lane, 2> lane_;
};

Access write_access(uint16_t word, uint64_t data, uint8_t strb = 0xff) { return {true, word, data, strb}; }
Access read_access(uint16_t word) { return {false, word, 0, 0}; }

// ----------------------------------------------------------------------------
// Register and sequencer helpers
// ----------------------------------------------------------------------------
uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

void clear_status(Harness &h) {
  uint64_t status = h.fault_status();
  if (status & 0xffffffffull) h.apb_write(reg::FCU_STATUS_LO, uint32_t(status));
  if (status >> 32) h.apb_write(reg::FCU_STATUS_HI, uint32_t(status >> 32));
}

uint32_t ctrl_value(Harness &h) {
  return h.regs().value(reg::CTRL) & ~(reg::CTRL_CLOSE_REQ | reg::CTRL_SELFTEST_REQ);
}

void set_scrub(Harness &h, bool on) {
  uint32_t ctrl = ctrl_value(h);
  h.apb_write(reg::CTRL, on ? ctrl | reg::CTRL_SCRUB_EN : ctrl & ~reg::CTRL_SCRUB_EN);
  h.run(8);
}

bool commit_now(Harness &h) {
  uint64_t before = h.commits();
  h.apb_write(reg::CTRL, ctrl_value(h) | reg::CTRL_CLOSE_REQ);
  bool done = h.run_until([&] { return h.commits() > before; }, 4000, "the software close");
  h.run_until([&] { return h.fence_open() && !h.in_selftest() && !h.probe().core_in[0].halt_req; }, 4000,
              "the resume after the software close");
  return done;
}

void set_reaction(Harness &h, int source, Reaction reaction) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | uint32_t(reaction) << shift);
}

void expect_status(Harness &h, uint64_t want, uint64_t allowed, const std::string &when) {
  uint64_t status = h.fault_status();
  if ((status & want) != want || (status & ~(want | allowed)))
    h.fail("fault status " + status_text(status) + " " + when + ", expected " + status_text(want) +
           (allowed ? " with at most " + status_text(allowed) + " beside it" : ""));
}

bool wait_recovered(Harness &h, const std::string &what) {
  bool started = h.run_until([&] { return h.probe().discard || h.failstop(); }, RECOVERY_LIMIT,
                             "the recovery after " + what);
  if (!started || h.failstop()) return false;
  h.run(20);
  bool done = h.run_until([&] { return (h.fence_open() && !h.in_selftest()) || h.failstop(); }, RECOVERY_LIMIT,
                          "the fence reopening after " + what);
  if (done && h.failstop()) {
    h.fail("fail-stop in the recovery after " + what + ", fault status " + status_text(h.fault_status()));
    return false;
  }
  return done;
}

void expect_recoveries(Harness &h, uint32_t want, const std::string &when) {
  uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
  if (recoveries != want)
    h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + " " + when + ", expected " + std::to_string(want));
  if (h.failstop()) h.fail("fail-stop " + when);
}

void expect_word(Harness &h, TcmArray &tcm, const TcmImage &image, uint16_t word, const std::string &when) {
  TcmCode seen = tcm.peek(word), want = image.word(word);
  if (seen != want)
    h.fail("word " + hex(word, 4) + " holds " + text(seen) + " " + when + ", expected " + text(want));
}

Expected ideal_run(const ProgramConfig &program, const std::vector<IrqPulse> &irqs, Failures &failures) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  r.irqs                  = irqs;
  DirectRig rig(r);
  std::string error = rig.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  return rig.expected();
}

struct Scene {
  Harness  &h;
  TcmArray &tcm;
  Ports    &ports;
  TcmImage  image;
};

// A short program runs to its end, then the body drives the TCM ports. The
// run closes with the program's own checks unless it ended in fail-stop.
void tcm_run(const Options &o, int argc, char **argv, Failures &failures, const std::function<void(Scene &)> &body) {
  ProgramConfig program;
  program.seed       = o.seed;
  program.ops        = o.cycles ? uint32_t(o.cycles) : 1500;
  program.cold_words = LARGE_FOOTPRINT;
  Expected expected = ideal_run(program, {}, failures);
  SubordinateConfig system;
  system.seed = o.seed;
  Harness h(o, program, system, argc, argv);
  power_up(h);
  bool running = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                             "start-up with the fence open");
  if (running)
    h.run_until([&] { return h.core(0).finished() && h.core(1).finished(); }, 40 * expected.cycles + 200000,
                "the end of the program");
  if (!h.failed()) {
    TcmArray tcm(h);
    Ports ports(h);
    Scene scene{h, tcm, ports, {}};
    if (!h.failed()) body(scene);
  }
  h.set_tcm_driver({});
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// Writes a word and commits it, in the array and in the image
void committed_store(Scene &s, uint16_t word, uint64_t data) {
  s.ports.access({write_access(word, data)}, "the store to word " + hex(word, 4));
  s.image.write(word, data, 0xff);
  commit_now(s.h);
  s.image.commit();
  clear_status(s.h);
  s.image.clear_sources();
}

// ----------------------------------------------------------------------------
// Core read of a correctable word with the scrubber off
// ----------------------------------------------------------------------------
// The read returns the corrected data, raises TCM_CE and repairs the array
// word. The check variant flips a check bit in place of a data bit.
void test_post_read_ce(const Options &o, int argc, char **argv, Failures &failures) {
  tcm_run(o, argc, argv, failures, [&](Scene &s) {
    uint16_t word = pick_word(o, 1);
    uint64_t data = mix(o.seed + 2);
    set_scrub(s.h, false);
    committed_store(s, word, data);

    uint64_t data_mask  = o.filter == "check" ? 0 : 1ull << pick(o, 3, 64);
    uint8_t  check_mask = o.filter == "check" ? uint8_t(1u << pick(o, 3, 8)) : 0;
    s.tcm.flip(word, data_mask, check_mask);
    s.image.flip(word, data_mask, check_mask);
    expect_word(s.h, s.tcm, s.image, word, "after the flip");

    TcmRead want = s.image.read(word);
    s.ports.access({read_access(word)}, "the read of the flipped word");
    for (int c = 0; c < 2; ++c) {
      const std::vector<ReadResult> &reads = s.ports.reads(c);
      if (reads.size() != 1 || reads[0].error || reads[0].data != want.data)
        s.h.fail("core " + std::to_string(c) + " read " + (reads.empty() ? "nothing" : hex(reads[0].data)) +
                 (!reads.empty() && reads[0].error ? " with error" : "") + ", expected " + hex(want.data));
    }
    s.h.run(40);
    expect_word(s.h, s.tcm, s.image, word, "after the core read with the scrubber off");
    expect_status(s.h, s.image.sources(), 0, "after the core read of a correctable word");
    expect_recoveries(s.h, 0, "after the core read of a correctable word");

    // Second read finds a clean word and raises nothing
    clear_status(s.h);
    s.image.clear_sources();
    want = s.image.read(word);
    s.ports.access({read_access(word)}, "the second read");
    s.h.run(20);
    expect_status(s.h, 0, 0, "after a read of the repaired word");
    if (!s.ports.reads(0).empty() && s.ports.reads(0)[0].data != want.data)
      s.h.fail("second read gave " + hex(s.ports.reads(0)[0].data) + ", expected " + hex(want.data));
  });
}

// ----------------------------------------------------------------------------
// Write-back of a logged word met by a recovery
// ----------------------------------------------------------------------------
// Word W holds A from the last commit and B from this epoch. A core read
// corrects a flipped bit of B and queues its write-back, and a core 1
// write-data flip k cycles after core 1's copy of the read starts a recovery.
// The replay must leave A in W for every k. The scrub variant keeps the
// scrubber running through the recoveries.
void test_post_writeback_recover(const Options &o, int argc, char **argv, Failures &failures) {
  constexpr int OFFSETS = 8;
  tcm_run(o, argc, argv, failures, [&](Scene &s) {
    Harness &h    = s.h;
    uint16_t word = pick_word(o, 11);
    h.apb_write(reg::FAULT_POLICY, POLICY_CLEAR_EACH);
    set_scrub(h, o.filter == "scrub");
    committed_store(s, word, mix(o.seed + 12));
    uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);

    for (int k = 0; k < OFFSETS && !h.failed(); ++k) {
      std::string when = "with the mismatch " + std::to_string(k) + " cycles after the read";
      uint64_t second  = mix(o.seed * 3 + uint64_t(k));
      s.ports.access({write_access(word, second)}, "the store of this epoch");
      s.image.write(word, second, 0xff);
      uint64_t mask = 1ull << pick(o, 20 + k, 64);
      s.tcm.flip(word, mask, 0);
      s.image.flip(word, mask, 0);

      TcmRead want = s.image.read(word);
      s.ports.start({read_access(word)});
      if (!h.run_until([&] { return !s.ports.issued().empty(); }, 200, "the read handshake")) break;
      uint64_t at = std::max(h.now(), s.ports.issued()[0] + uint64_t(h.options.skew) + uint64_t(k));
      h.flip_output(1, output_bit("axi.w.data[63]"), at);
      if (!wait_recovered(h, "the flip " + when)) break;
      s.image.recover();
      recoveries++;

      const std::vector<ReadResult> &reads = s.ports.reads(0);
      if (reads.empty() || reads[0].error || reads[0].data != want.data)
        h.fail("core 0 read " + (reads.empty() ? std::string("nothing") : hex(reads[0].data)) + " " + when +
               ", expected " + hex(want.data));
      expect_word(h, s.tcm, s.image, word, "after the recovery " + when);
      expect_status(h, 1ull << SRC_TCM_CE, 1ull << SRC_CMP0 | 1ull << SRC_CMP1, "after the recovery " + when);
      expect_recoveries(h, recoveries, "after the recovery " + when);
      clear_status(h);
      s.image.clear_sources();
      commit_now(h);
      s.image.commit();
      h.run(200);
      expect_word(h, s.tcm, s.image, word, "200 cycles after the commit " + when);
    }
  });
}

// ----------------------------------------------------------------------------
// Full store over an uncorrectable word, then a recovery
// ----------------------------------------------------------------------------
// The undo log keeps the raw code word, and the replay restores it exactly
// and raises nothing for it. The next core read gives the error flag and
// TCM_RD. A committed full store then repairs the word.
void test_post_undo_raw(const Options &o, int argc, char **argv, Failures &failures) {
  tcm_run(o, argc, argv, failures, [&](Scene &s) {
    Harness &h    = s.h;
    uint16_t word = pick_word(o, 31);
    set_scrub(h, false);
    committed_store(s, word, mix(o.seed + 32));

    uint64_t bits = two_bits(o, 33);
    s.tcm.flip(word, bits, 0);
    s.image.flip(word, bits, 0);
    uint64_t data = mix(o.seed + 34);
    s.ports.access({write_access(word, data)}, "the full store over the uncorrectable word");
    s.image.write(word, data, 0xff);
    expect_word(h, s.tcm, s.image, word, "after the full store");
    expect_status(h, s.image.sources(), 0, "after the full store over an uncorrectable word");

    h.release().mismatch(h.now());
    h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_CMP0);
    h.apb_write(reg::FCU_INJECT_LO, 0);
    if (!wait_recovered(h, "the injected alarm")) return;
    s.image.recover();
    expect_word(h, s.tcm, s.image, word, "after the undo replay");
    expect_status(h, 1ull << SRC_CMP0, 0, "after the replay of a raw uncorrectable entry");
    expect_recoveries(h, 1, "after the replay of a raw uncorrectable entry");
    clear_status(h);

    // The restored word is still uncorrectable for the cores
    s.image.clear_sources();
    TcmRead want = s.image.read(word);
    s.ports.start({read_access(word)});
    if (!wait_recovered(h, "the read of the restored word")) return;
    for (int c = 0; c < 2; ++c) {
      const std::vector<ReadResult> &reads = s.ports.reads(c);
      if (reads.empty() || reads[0].error != want.error || reads[0].data != want.data)
        h.fail("core " + std::to_string(c) + " read " + (reads.empty() ? std::string("nothing") : hex(reads[0].data)) +
               (!reads.empty() && reads[0].error ? " with error" : " without error") + " from the restored word, expected " +
               hex(want.data) + " with error");
    }
    expect_status(h, s.image.sources(), 1ull << SRC_TCM_UE, "after the read of the restored word");
    expect_recoveries(h, 2, "after the read of the restored word");
    expect_word(h, s.tcm, s.image, word, "after the second recovery");

    clear_status(h);
    s.image.clear_sources();
    s.ports.access({write_access(word, ~data)}, "the repairing store");
    s.image.write(word, ~data, 0xff);
    commit_now(h);
    s.image.commit();
    expect_word(h, s.tcm, s.image, word, "after a committed full store over it");
    expect_status(h, 0, 0, "after the repairing store");
  });
}

// ----------------------------------------------------------------------------
// Register field copies
// ----------------------------------------------------------------------------
struct Field {
  const char *name;
  int         number;  // field number of tb_reg_force
  int         width;
  uint32_t    addr;
  int         stride;  // bits per register of an array field
  bool        fcu;     // locks with LOCK.FCU
};

const std::vector<Field> &fields() {
  static const std::vector<Field> list = {
      {"skew", 1, 2, reg::SKEW, 0, false},
      {"epoch_timer", 2, 32, reg::EPOCH_TIMER, 0, false},
      {"region_limit", 10, 8 * 28, reg::REGION_LIMIT, 28, false},
      {"react", 12, 64 * 3, reg::FCU_REACT, 24, true},
      {"inject", 13, 64, reg::FCU_INJECT_LO, 32, true},
      {"wdt_min", 15, 24, reg::WDT_WINDOW_MIN, 0, false},
      {"wdt_max", 16, 24, reg::WDT_WINDOW_MAX, 0, false},
  };
  return list;
}

// Unused sources, whose reaction is log, take the reaction and injection flips
constexpr int SPARE_FIRST = 24;
constexpr int SPARES      = 8;

int field_bit(const Options &o, const Field &f, int salt) {
  int spare = SPARE_FIRST + pick(o, salt, SPARES);
  if (f.number == 12) return spare * 3 + pick(o, salt + 1, 3);
  if (f.number == 13) return spare;
  return pick(o, salt, f.width);
}

uint32_t field_register(const Field &f, int index) {
  return f.addr + (f.stride ? uint32_t(index / f.stride) * 4 : 0);
}

class Copies {
 public:
  Copies(Harness &h, const Field &f) : h_(h), field_(f) {}

  bool flip(int copy, int index) {
    if (!tb_reg_flip) {
      h_.fail("the testbench has no tb_reg_flip, the register copies cannot be flipped");
      return false;
    }
    svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
    if (!scope) {
      h_.fail("no DPI scope TOP.hwd_tb_top");
      return false;
    }
    svSetScope(scope);
    if (!tb_reg_flip(copy, field_.number, index)) {
      h_.fail(std::string("tb_reg_flip refused copy ") + std::to_string(copy) + " of " + field_.name + " bit " +
              std::to_string(index));
      return false;
    }
    model_.flip(copy, index);
    return true;
  }

  CopyState settle() { return model_.settle(); }
  void written() { model_.write(); }

 private:
  Harness &h_;
  Field field_;
  RegCopyModel model_;
};

// Status bits that a flipped injection bit of copy 0 can set before the
// copy is reloaded
uint64_t spare_status(const Field &f, int copy, int index) {
  return f.number == 13 && copy == 0 ? 1ull << index : 0;
}

// Waits for the register sources and checks them against the copy model
void expect_copy_state(Harness &h, CopyState state, uint64_t spare, const std::string &what) {
  uint64_t want = state == CopyState::CORRECTED ? 1ull << SRC_REG_CE : state == CopyState::UNRESOLVED ? 1ull << SRC_REG : 0;
  uint64_t from = h.now();
  if (want) {
    h.run_until([&] { return (h.fault_status() & want) == want; }, 40, "the register error after " + what);
    h.note(what + ": " + source_name(state == CopyState::CORRECTED ? SRC_REG_CE : SRC_REG) + " seen within " +
           std::to_string(h.now() - from) + " cycles");
  }
  h.run(20);
  expect_status(h, want, spare, "after " + what);
}

// One field, one seeded bit, unlocked or locked. A flip in copy 0 and then
// one in copy 1 are each corrected and reported once as REG_CE. A data and
// a parity flip in one copy leave a difference that parity cannot resolve,
// which REG reports after every clear until the field is written, where
// that is allowed, and until the block reset. The design's assertions state
// fault-free behaviour, so they are off from the first flip to the reset.
void test_post_reg_flip(const Options &o, int argc, char **argv, Failures &failures) {
  size_t colon       = o.filter.find(':');
  std::string name   = o.filter.substr(0, colon);
  bool locked        = colon != std::string::npos && o.filter.substr(colon + 1) == "locked";
  const Field *field = nullptr;
  for (const Field &f : fields())
    if (name == f.name) field = &f;
  if (!field) {
    failures.push_back("no register field " + name);
    return;
  }

  ProgramConfig program;
  program.seed      = o.seed;
  program.ops       = o.cycles ? uint32_t(o.cycles) : 8000;
  Expected expected = ideal_run(program, {}, failures);
  SubordinateConfig system;
  system.seed = o.seed;
  Harness h(o, program, system, argc, argv);
  power_up(h);
  if (!h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0; }, 4000, "start-up with the fence open")) {
    for (const auto &f : h.failures()) failures.push_back(f);
    return;
  }

  set_reaction(h, SRC_REG, REACT_IRQ);
  if (locked) h.apb_write(reg::LOCK, 3);
  h.run(100);
  clear_status(h);
  int index      = field_bit(o, *field, 7);
  uint32_t addr  = field_register(*field, index);
  uint32_t value = h.regs().value(addr);
  Copies copies(h, *field);
  h.assertions(false);
  std::string where = std::string(field->name) + " bit " + std::to_string(index) + (locked ? " (locked)" : "");

  // Single flips
  for (int copy = 0; copy < 2 && !h.failed(); ++copy) {
    std::string what = "a flip of copy " + std::to_string(copy) + " of " + where;
    if (!copies.flip(copy, index)) break;
    CopyState state = copies.settle();
    expect_copy_state(h, state, spare_status(*field, copy, index), what);
    clear_status(h);
    h.run(200);
    expect_status(h, 0, 0, "200 cycles after " + what + " was cleared");
    h.apb_read(addr);
    if (h.irq() || h.failstop() || !h.fence_open()) h.fail("interrupt, fail-stop or closed fence after " + what);
  }

  // Parity and data of one copy
  if (!h.failed()) {
    int copy         = pick(o, 9, 2);
    std::string what = "a data and a parity flip in copy " + std::to_string(copy) + " of " + where;
    if (copies.flip(copy, index) && copies.flip(copy, -1)) {
      CopyState state = copies.settle();
      expect_copy_state(h, state, spare_status(*field, copy, index), what);
      for (int round = 0; round < 3 && state == CopyState::UNRESOLVED; ++round) {
        clear_status(h);
        h.run(100);
        expect_status(h, 1ull << SRC_REG, spare_status(*field, copy, index), "after " + what + " and a clear");
        if (!h.irq()) h.fail("interrupt low while REG stays reported after " + what);
      }
      if (!locked) {
        h.apb_write(addr, value);
        copies.written();
        h.run(20);
        clear_status(h);
        h.run(100);
        expect_status(h, 0, 0, "after " + what + " and a write of the field");
        if (copies.flip(1 - copy, index) && copies.flip(1 - copy, -1)) {
          state = copies.settle();
          expect_copy_state(h, state, spare_status(*field, 1 - copy, index), "a second double flip of " + where);
        }
      }
    }
  }

  // Block reset
  if (!h.failed()) {
    uint64_t spare = h.fault_status() & ~(1ull << SRC_REG);
    if (spare >> SRC_REG_CE & 1) h.fail("REG_CE reported for a difference that parity cannot resolve");
    power_up(h);
    h.assertions(true);
    copies.written();
    h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0; }, 4000, "start-up after the block reset");
    h.run(500);
    expect_status(h, 0, 0, "after the block reset that follows the double flip");
    if (h.failstop()) h.fail("fail-stop after the block reset");
  }
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Core readies against the payload of the same cycle
// ----------------------------------------------------------------------------
// A program with device and non-idempotent accesses runs with random
// payloads while each valid is low. In every cycle the harness also
// re-evaluates the block with other payloads, and no ready may follow them.
void test_post_ready_payload(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig program;
  program.seed      = o.seed;
  program.ops       = o.cycles ? uint32_t(o.cycles) : 8000;
  program.tcm_16ths = 6;
  program.device_pm = 40;
  program.ni_pm     = 8;
  program.bload_pm  = 10;
  program.bstore_pm = 10;
  Expected expected = ideal_run(program, {}, failures);
  SubordinateConfig system;
  system.seed         = o.seed;
  system.ready_chance = 1.0 - o.backpressure;
  system.valid_chance = 1.0 - o.backpressure / 2;
  Harness h(o, program, system, argc, argv);
  power_up(h, [&] {
    h.apb_write(reg::REGION_BASE, uint32_t(NIDEV_BASE >> 12));
    h.apb_write(reg::REGION_LIMIT, uint32_t((NIDEV_BASE + NIDEV_SIZE - 1) >> 12));
    h.apb_write(reg::REGION_EN, 1);
  });
  h.idle_payload_noise(true);
  h.probe_payload(true, o.seed);

  // A held access is never taken in the first cycle of its valid
  std::array<bool, 2> was_valid{false, false};
  uint64_t ni_taken = 0;
  h.set_observer([&] {
    const RecoveryProbe &p = h.probe();
    const CoreOut &out     = p.core_out[0];
    const CoreIn  &in      = p.core_in[0];
    std::array<bool, 2> valid{out.aw_valid, out.ar_valid};
    std::array<bool, 2> ready{in.aw_ready, in.ar_ready};
    std::array<const AxiAx *, 2> ax{&out.aw, &out.ar};
    for (int k = 0; k < 2; ++k) {
      if (valid[size_t(k)] && ready[size_t(k)] && h.regs().in_ni_region(ax[size_t(k)]->addr)) {
        ni_taken++;
        if (!was_valid[size_t(k)])
          h.fail("cycle " + std::to_string(p.cycle) + ": " + (k ? "AR" : "AW") + " to non-idempotent " +
                 hex(ax[size_t(k)]->addr, 10) + " taken in the first cycle of its valid");
      }
      was_valid[size_t(k)] = valid[size_t(k)] && !ready[size_t(k)];
    }
  });
  if (h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0; }, 4000, "start-up with the fence open")) {
    h.finish(expected, true);
    const Harness::PayloadCounts &counts = h.payload_counts();
    h.note("payload probes: " + std::to_string(counts.cycles) + " cycles, " + std::to_string(counts.ni_valid) +
           " with a non-idempotent valid, " + std::to_string(counts.plain_valid) + " with a plain valid, " +
           std::to_string(counts.idle) + " with AW and AR idle");
    h.note(std::to_string(ni_taken) + " non-idempotent addresses taken at core 0");
    if (counts.ni_valid == 0 || counts.plain_valid == 0)
      h.fail("the run presented no non-idempotent or no plain address");
    for (const std::string &d : h.payload_dependence()) h.fail("ready follows the payload: " + d);
    if (read_reg(h, reg::CLOSE_COUNT + 4 * 4) == 0) h.fail("no non-idempotent close");
  }
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Interrupt latency after a recovery
// ----------------------------------------------------------------------------
// A line raised during a recovery waits for the hold to fall. The latency is
// counted from the discard to the fall of core 0's hold line, and its bound
// is 1,500 cycles plus the drain, or 2,100 plus the drain when a
// non-idempotent access waits in the replay slot for its repeat. The drain
// counts the cycles of the recovery in which a system read is still owed a
// beat. Core 0 must then enter the handler, and not before the fall.
constexpr uint64_t HOLD_BOUND_PLAIN = 1500;
constexpr uint64_t HOLD_BOUND_NI    = 2100;
constexpr int      LATENCY_LINE     = 21;

void test_post_irq_latency(const Options &o, int argc, char **argv, Failures &failures) {
  bool ni = o.filter == "ni";
  ProgramConfig program;
  program.seed      = o.seed;
  program.ops       = o.cycles ? uint32_t(o.cycles) : 20000;
  program.ni_pm     = ni ? 1 : 0;
  program.tcm_16ths = 10;
  RigConfig rig;
  rig.program               = program;
  rig.system.memory_latency = 1;
  rig.system.device_latency = 1;
  rig.system.write_latency  = 1;
  DirectRig plain(rig);
  plain.run();
  uint64_t raise_at = plain.core().cycles() / 3;
  std::vector<IrqPulse> irqs = {{raise_at, LATENCY_LINE, ~0ull >> 2}};
  Expected expected          = ideal_run(program, irqs, failures);

  SubordinateConfig system;
  system.seed = o.seed;
  Harness h(o, program, system, argc, argv);
  power_up(h, [&] {
    if (!ni) return;
    h.apb_write(reg::REGION_BASE, uint32_t(NIDEV_BASE >> 12));
    h.apb_write(reg::REGION_LIMIT, uint32_t((NIDEV_BASE + NIDEV_SIZE - 1) >> 12));
    h.apb_write(reg::REGION_EN, 1);
  });
  h.check_lines(true);

  bool ok = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0; }, 4000, "start-up with the fence open");
  if (ok) ok = h.run_until([&] { return h.now() >= raise_at / 2 && !h.in_selftest() && h.fence_open(); },
                           4 * raise_at + 40000, "the middle of the program");

  // A non-idempotent access sent in this epoch puts it in the replay slot
  if (ok && ni)
    ok = h.run_until([&] {
      const AxiReq &q = h.system_request(0);
      const AxiRsp &r = h.system_response(0);
      return (q.ar_valid && r.ar_ready && h.regs().in_ni_region(q.ar.addr)) ||
             (q.aw_valid && r.aw_ready && h.regs().in_ni_region(q.aw.addr));
    }, 200000, "a non-idempotent access on system port 0");

  uint64_t discard = 0, rise = 0, resume = 0, fall = 0, taken = 0, drain = 0;
  if (ok) {
    h.flip_output(1, output_bit("axi.w.data[63]"), h.now() + 3);
    ok      = h.run_until([&] { return h.probe().discard; }, 200, "the recovery");
    discard = h.probe().cycle;
    rise    = discard + 10;
    h.add_irq({rise, LATENCY_LINE, ~0ull >> 2});
  }

  // Discard to the fall of the hold, counting the drain on the way
  if (ok) {
    ok = h.run_until([&] {
      const RecoveryProbe &p = h.probe();
      if (p.cycle > discard && !resume && p.reads_outstanding > 0) drain++;
      if (p.cycle > discard && !resume && p.core_in[0].resume) resume = p.cycle;
      if (h.core(0).in_handler() && !taken) taken = p.cycle;
      return p.cycle > discard && !p.core_in[0].irq_hold;
    }, 60000, "the fall of core 0's hold line");
    fall = h.probe().cycle;
  }
  if (ok) {
    uint64_t latency = fall - discard;
    uint64_t bound   = (ni ? HOLD_BOUND_NI : HOLD_BOUND_PLAIN) + drain;
    h.note(std::string("request latency after a recovery") + (ni ? " with a repeated non-idempotent access" : "") +
           ": hold fell " + std::to_string(latency) + " cycles after the discard (" +
           std::to_string(resume ? int64_t(fall) - int64_t(resume) : -1) + " after the resume), drain " +
           std::to_string(drain) + ", bound " + std::to_string(bound));
    if (latency > bound)
      h.fail("hold fell " + std::to_string(latency) + " cycles after the discard, bound " + std::to_string(bound));
    if (taken && taken <= fall) h.fail("core 0 entered the handler while its hold line was high");
    ok = h.run_until([&] { return h.core(0).in_handler(); }, 4000, "core 0 entering the handler after the hold fell");
    if (ok) {
      taken = h.now();
      h.note("core 0 entered the handler " + std::to_string(taken - fall) + " cycles after the hold fell, " +
             std::to_string(taken - rise) + " after the line rose");
    }
  }
  if (ok) h.finish(expected, false);
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// The new model parts alone
// ----------------------------------------------------------------------------
// Hand-worked cases of the TCM image and the register copy model, without
// the design.
void test_post_model(const Options &o, int, char **, Failures &failures) {
  auto expect = [&](bool ok, const std::string &what) {
    if (!ok) failures.push_back("model: " + what);
  };

  TcmImage image;
  uint16_t word = pick_word(o, 1);
  uint64_t a = mix(o.seed + 1), b = mix(o.seed + 2);
  expect(image.word(word) == tcm_clean(0, word), "an untouched word reads as cleared");
  image.write(word, a, 0xff);
  image.commit();
  image.write(word, b, 0x0f);
  uint64_t merged = (a & ~0xffffffffull) | (b & 0xffffffffull);
  expect(image.word(word) == tcm_clean(merged, word) && image.sources() == 0, "a partial store merges");
  image.recover();
  expect(image.word(word) == tcm_clean(a, word), "the replay restores the committed word");

  image.flip(word, 1ull << 5, 0);
  TcmRead read = image.read(word);
  expect(read.data == a && !read.error && image.sources() == 1ull << SRC_TCM_CE, "a read corrects one bit");
  expect(image.word(word) == tcm_clean(a, word), "a corrected read repairs the word");

  image.clear_sources();
  image.flip(word, 3ull << 9, 0);
  TcmCode raw = image.word(word);
  image.write(word, b, 0xff);
  expect(image.sources() == 0 && image.undo_entries() == 1, "a full store logs an uncorrectable word quietly");
  image.recover();
  expect(image.word(word) == raw && image.sources() == 0, "the replay restores the raw uncorrectable word");
  read = image.read(word);
  expect(read.error && image.sources() == 1ull << SRC_TCM_RD, "the restored word stays uncorrectable");

  struct Case {
    std::vector<std::pair<int, int>> flips;
    CopyState want;
    const char *what;
  };
  const std::vector<Case> cases = {
      {{{0, 3}}, CopyState::CORRECTED, "one bit of copy 0"},
      {{{1, 3}}, CopyState::CORRECTED, "one bit of copy 1"},
      {{{0, -1}}, CopyState::EQUAL, "the parity of copy 0 alone"},
      {{{0, 3}, {0, -1}}, CopyState::UNRESOLVED, "a bit and the parity of copy 0"},
      {{{0, 3}, {1, 4}}, CopyState::UNRESOLVED, "different bits of both copies"},
      {{{0, 3}, {0, 4}}, CopyState::UNRESOLVED, "two bits of copy 0"},
      {{{0, 3}, {1, 3}}, CopyState::EQUAL, "the same bit of both copies"},
  };
  for (const Case &c : cases) {
    RegCopyModel model;
    for (const auto &f : c.flips) model.flip(f.first, f.second);
    CopyState state = model.settle();
    expect(state == c.want, std::string("register copies after ") + c.what);
    if (state == CopyState::CORRECTED) expect(model.settle() == CopyState::EQUAL, std::string("second look after ") + c.what);
  }
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct PostRegistrar {
  PostRegistrar() {
    auto &r                       = test_registry();
    r["post_model"]               = test_post_model;
    r["post_read_ce"]             = test_post_read_ce;
    r["post_writeback_recover"]   = test_post_writeback_recover;
    r["post_undo_raw"]            = test_post_undo_raw;
    r["post_reg_flip"]            = test_post_reg_flip;
    r["post_ready_payload"]       = test_post_ready_payload;
    r["post_irq_latency"]         = test_post_irq_latency;
  }
} post_registrar;

}  // namespace
