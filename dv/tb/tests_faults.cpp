// ============================================================================
// tests_faults.cpp  TCM bit flips and register copy faults
// ============================================================================

#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "Vhwd_tb_top__Dpi.h"
#include "harness.h"
#include "secded.h"
#include "svdpi.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr int      BANK_ROWS        = 2048;
constexpr int      BANKS            = 8;
constexpr int      MACRO_W          = 39;
constexpr uint64_t MACRO_MASK       = (1ull << MACRO_W) - 1;
constexpr uint32_t FAULT_COUNT_SHIFT = 8;
constexpr uint32_t FAULT_COUNT_MASK  = 7;
constexpr uint32_t FIRST_VALID      = 1u << 31;
constexpr uint32_t FAULT_LIMIT_MASK = 7;
// Two scrub passes of 16,384 words with room for the core accesses
constexpr uint64_t SCRUB_LIMIT      = 40000;
// One pass with the cores idle
constexpr uint64_t SCRUB_PASS       = 20000;
constexpr uint64_t RECOVERY_LIMIT   = 6000;

// Words outside the program's footprint (words 0 to 2047 and the interrupt
// and debug words from 4096)
constexpr uint16_t FREE_LOW  = 0x1100;
constexpr uint16_t FREE_HIGH = 0x3fff;

std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", (unsigned long long)value);
  return text;
}

std::string hex16(uint32_t value) {
  char text[12];
  std::snprintf(text, sizeof text, "0x%04x", value);
  return text;
}

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  return x ^ (x >> 33);
}

uint64_t strobe_mask(uint8_t strb) {
  uint64_t mask = 0;
  for (int b = 0; b < 8; ++b)
    if (strb >> b & 1) mask |= 0xffull << (8 * b);
  return mask;
}

// ----------------------------------------------------------------------------
// Stored TCM words
// ----------------------------------------------------------------------------
// Bank and row from the physical word address, and the code word
// {check, data} split over the two macros with its low 39 bits in column 0.
struct Code {
  uint64_t data  = 0;
  uint8_t  check = 0;
  bool operator==(const Code &o) const { return data == o.data && check == o.check; }
  bool operator!=(const Code &o) const { return !(*this == o); }
};

std::string text(const Code &c) {
  char buffer[48];
  std::snprintf(buffer, sizeof buffer, "%s check 0x%02x", hex64(c.data).c_str(), c.check);
  return buffer;
}

Code clean_code(uint64_t data, uint16_t word) { return {data, secded_check(data, word)}; }

int bank_of(uint16_t word) { return (word >> 13 & 1) * 4 + (word & 3); }
int row_of(uint16_t word) { return word >> 2 & (BANK_ROWS - 1); }

class TcmArray {
 public:
  explicit TcmArray(Harness &h) : h_(h) {
    scope_ = svGetScopeFromName("TOP.hwd_tb_top");
    if (!scope_) h_.fail("no DPI scope TOP.hwd_tb_top, the TCM cannot be reached");
  }

  bool raw(int bank, int row, uint64_t &low, uint64_t &high) {
    long long l = 0, hi = 0;
    if (!scope_) return false;
    svSetScope(scope_);
    if (!tb_tcm_peek(bank, row, &l, &hi)) {
      h_.fail("the TCM peek point is not available");
      return false;
    }
    low  = uint64_t(l) & MACRO_MASK;
    high = uint64_t(hi) & MACRO_MASK;
    return true;
  }

  Code peek(uint16_t word) {
    uint64_t low = 0, high = 0;
    raw(bank_of(word), row_of(word), low, high);
    Code c;
    c.data  = low | high << MACRO_W;
    c.check = uint8_t(high >> (64 - MACRO_W));
    return c;
  }

  // Inverts data bits and check bits of one stored word. An uncorrectable
  // result is announced to the release checker as a fault, because the
  // fail-stop that it can lead to zeroes the strobes of a draining burst in
  // the cycle in which the harness first sees the fail-stop.
  void flip(uint16_t word, uint64_t data_mask, uint8_t check_mask) {
    if (!scope_) return;
    Code before = peek(word);
    if (__builtin_popcountll(data_mask) + __builtin_popcount(check_mask) > 1) h_.release().mismatch(h_.now());
    uint64_t low  = data_mask & MACRO_MASK;
    uint64_t high = (data_mask >> MACRO_W | uint64_t(check_mask) << (64 - MACRO_W)) & MACRO_MASK;
    svSetScope(scope_);
    if (!tb_tcm_flip(bank_of(word), row_of(word), (long long)low, (long long)high))
      h_.fail("the TCM flip point is not available");
    Code after = peek(word);
    if (after.data != (before.data ^ data_mask) || after.check != uint8_t(before.check ^ check_mask))
      h_.fail("word " + hex16(word) + " holds " + text(after) + " after a flip of " + text(before));
    if (h_.options.verbose)
      std::printf("cycle %llu: word %s flipped, data mask %s, check mask 0x%02x\n", (unsigned long long)h_.now(),
                  hex16(word).c_str(), hex64(data_mask).c_str(), check_mask);
  }

 private:
  Harness &h_;
  svScope scope_ = nullptr;
};

// ----------------------------------------------------------------------------
// Directed TCM accesses on both core ports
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
};

// Core 1 runs the same queue S cycles after core 0 and follows core 0's
// readies through the skew line. A core put in reset drops what is left.
struct Lane {
  std::deque<Access> queue;
  bool     presenting = false;
  bool     read_wait  = false;
  uint16_t read_word  = 0;
  uint64_t start      = 0;
  uint64_t seen       = ~0ull;
  std::vector<ReadResult> reads;
  bool idle() const { return queue.empty() && !presenting && !read_wait; }
};

class Ports {
 public:
  explicit Ports(Harness &h) : h_(h) {}
  ~Ports() { h_.set_tcm_driver({}); }

  void start(const std::vector<Access> &accesses) {
    for (int c = 0; c < 2; ++c) {
      lane_[c].queue.assign(accesses.begin(), accesses.end());
      lane_[c].reads.clear();
      lane_[c].start = h_.now() + (c ? uint64_t(h_.options.skew) : 0);
    }
    h_.set_tcm_driver([this](int core, CoreOut &out) { drive(core, out); });
  }

  bool run(const std::string &what, uint64_t limit = 2000) {
    return h_.run_until([&] { return (lane_[0].idle() && lane_[1].idle()) || h_.failstop(); }, limit, what);
  }

  // Runs the accesses to the end, core 1 included
  bool access(const std::vector<Access> &accesses, const std::string &what) {
    start(accesses);
    bool done = run(what);
    h_.run(4);
    return done;
  }

  const std::vector<ReadResult> &reads(int core) const { return lane_[core].reads; }

 private:
  void observe(int c) {
    Lane &l               = lane_[c];
    const RecoveryProbe &p = h_.probe();
    if (p.cycle == l.seen) return;
    l.seen              = p.cycle;
    const CoreIn  &in   = p.core_in[c];
    const CoreOut &out  = p.core_out[c];
    if (l.read_wait) {
      l.read_wait = false;
      l.reads.push_back({l.read_word, in.tcm_rdata, bool(in.tcm_err)});
    }
    if (!in.rst_n) {
      l.queue.clear();
      l.presenting = false;
      return;
    }
    if (!l.presenting || !out.tcm_req || !in.tcm_ready) return;
    const Access &a = l.queue.front();
    if (!a.write) {
      l.read_wait = true;
      l.read_word = a.word;
    }
    l.presenting = false;
    l.queue.pop_front();
  }

  void drive(int c, CoreOut &out) {
    if (c == 0) {
      observe(0);
      observe(1);
    }
    Lane &l = lane_[c];
    if (h_.now() < l.start) return;
    const RecoveryProbe &p = h_.probe();
    const CoreIn &in       = p.core_in[c];
    if (!l.presenting && !l.queue.empty() && in.rst_n && !in.halt_req && !p.core_out[c].halted)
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
// Run frame
// ----------------------------------------------------------------------------
ProgramConfig short_program(const Options &o, uint32_t footprint) {
  ProgramConfig p;
  p.seed       = o.seed;
  p.ops        = o.cycles ? uint32_t(o.cycles) : 1500;
  p.cold_words = footprint;
  return p;
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

uint32_t fault_count(Harness &h) { return read_reg(h, reg::STATUS) >> FAULT_COUNT_SHIFT & FAULT_COUNT_MASK; }

void clear_status(Harness &h) {
  uint64_t status = h.fault_status();
  if (status & 0xffffffffull) h.apb_write(reg::FCU_STATUS_LO, uint32_t(status));
  if (status >> 32) h.apb_write(reg::FCU_STATUS_HI, uint32_t(status >> 32));
}

void set_scrub(Harness &h, bool on) {
  uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_CLOSE_REQ | reg::CTRL_SELFTEST_REQ);
  h.apb_write(reg::CTRL, on ? ctrl | reg::CTRL_SCRUB_EN : ctrl & ~reg::CTRL_SCRUB_EN);
  h.run(8);
}

// A software close, so that the next writes open a fresh undo log
bool commit_now(Harness &h) {
  uint64_t before = h.commits();
  uint32_t ctrl   = h.regs().value(reg::CTRL) & ~(reg::CTRL_CLOSE_REQ | reg::CTRL_SELFTEST_REQ);
  h.apb_write(reg::CTRL, ctrl | reg::CTRL_CLOSE_REQ);
  bool done = h.run_until([&] { return h.commits() > before; }, 4000, "the software close");
  h.run_until([&] { return h.fence_open() && !h.in_selftest() && !h.probe().core_in[0].halt_req; }, 4000,
              "the resume after the software close");
  return done;
}

std::string status_text(uint64_t status) {
  std::string names;
  for (int s = 0; s < NUM_SRC; ++s)
    if (status >> s & 1) names += std::string(names.empty() ? "" : " ") + source_name(s);
  return hex64(status) + (names.empty() ? "" : " (" + names + ")");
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
  return h.run_until([&] { return h.fence_open() && !h.in_selftest(); }, RECOVERY_LIMIT,
                     "the fence reopening after " + what);
}

void expect_recoveries(Harness &h, uint32_t want, const std::string &when) {
  uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
  uint32_t count      = fault_count(h);
  if (recoveries != want || count != want)
    h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + " and fault count " + std::to_string(count) + " " +
           when + ", expected " + std::to_string(want));
  if (h.failstop()) h.fail("fail-stop " + when);
}

void expect_stored(Harness &h, TcmArray &tcm, uint16_t word, const Code &want, const std::string &when) {
  Code got = tcm.peek(word);
  if (got != want)
    h.fail("word " + hex16(word) + " holds " + text(got) + " " + when + ", expected " + text(want));
}

struct Scene {
  Harness &h;
  TcmArray &tcm;
  Ports &ports;
  const Options &o;
};

// Short program to its end, then the body drives the TCM ports directly. The
// run closes with the program's own checks unless the body ended in
// fail-stop, which it then must have expected.
void fault_run(const Options &o, int argc, char **argv, Failures &failures,
               const std::function<void(Scene &)> &body, bool assertions = true,
               uint32_t footprint = LARGE_FOOTPRINT) {
  ProgramConfig program = short_program(o, footprint);
  Expected expected     = reference_run(program, failures);
  SubordinateConfig system;
  system.seed = o.seed;
  Harness h(o, program, system, argc, argv);
  power_up(h);
  h.assertions(assertions);
  bool running = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                             "start-up with the fence open");
  if (running)
    h.run_until([&] { return h.core(0).finished() && h.core(1).finished(); }, 40 * expected.cycles + 200000,
                "the end of the program");
  if (!h.failed()) {
    TcmArray tcm(h);
    Ports ports(h);
    Scene scene{h, tcm, ports, o};
    if (!h.failed()) body(scene);
  }
  h.set_tcm_driver({});
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// Seeded free word, its data bit and a second, different one
uint16_t pick_word(const Options &o, int salt) {
  uint64_t span = uint64_t(FREE_HIGH - FREE_LOW + 1);
  return uint16_t(FREE_LOW + mix(o.seed * 131 + uint64_t(salt)) % span);
}

int pick_bit(const Options &o, int salt, int width) { return int(mix(o.seed * 977 + uint64_t(salt)) % uint64_t(width)); }

uint64_t two_bits(const Options &o, int salt) {
  int first  = pick_bit(o, salt, 64);
  int second = (first + 1 + pick_bit(o, salt + 1, 63)) % 64;
  return 1ull << first | 1ull << second;
}

uint8_t partial_strobes(const Options &o, int salt) {
  uint8_t strb = uint8_t(mix(o.seed * 31 + uint64_t(salt)) % 254 + 1);
  return strb;
}

// ----------------------------------------------------------------------------
// Placement and initialization
// ----------------------------------------------------------------------------
// Every word outside the program's footprint reads zero data with the check
// bits of its own address after initialization, and written words land at
// the bank, row and bit place that the test assumes.
void test_tcm_map(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    int wrong = 0;
    for (uint32_t word = FREE_LOW; word <= FREE_HIGH; ++word) {
      Code got = s.tcm.peek(uint16_t(word));
      if (got != clean_code(0, uint16_t(word)) && wrong++ < 4)
        s.h.fail("word " + hex16(word) + " holds " + text(got) + " after initialization");
    }
    std::vector<uint16_t> words = {0x1100, 0x1101, 0x1102, 0x1103, 0x1ffc, 0x1fff, 0x2000, 0x2001,
                                   0x2002, 0x2003, 0x2ffe, 0x3ffd, 0x3fff, 0x2aa9, 0x1555, 0x35a6};
    std::vector<Access> accesses;
    for (uint16_t w : words) accesses.push_back(write_access(w, mix(o.seed ^ w)));
    for (uint16_t w : words) accesses.push_back(read_access(w));
    s.ports.access(accesses, "the placement writes");
    for (uint16_t w : words) expect_stored(s.h, s.tcm, w, clean_code(mix(o.seed ^ w), w), "after a full store");
    for (int c = 0; c < 2; ++c)
      for (const ReadResult &r : s.ports.reads(c))
        if (r.error || r.data != mix(o.seed ^ r.word))
          s.h.fail("core " + std::to_string(c) + " read " + hex64(r.data) + (r.error ? " with error" : "") +
                   " from word " + hex16(r.word));
    if (s.ports.reads(0).size() != words.size()) s.h.fail("core 0 finished only part of the reads");
    // Where the first word really is, when the assumed place is wrong
    if (s.tcm.peek(words[0]) != clean_code(mix(o.seed ^ words[0]), words[0])) {
      uint64_t want = mix(o.seed ^ words[0]);
      for (int bank = 0; bank < BANKS; ++bank)
        for (int row = 0; row < BANK_ROWS; ++row) {
          uint64_t low = 0, high = 0;
          s.tcm.raw(bank, row, low, high);
          if (low == (want & MACRO_MASK) || high == (want & MACRO_MASK))
            s.h.note("word " + hex16(words[0]) + " low bits found in bank " + std::to_string(bank) + " row " +
                     std::to_string(row));
        }
    }
    expect_status(s.h, 0, 0, "after the placement writes");
  });
}

// ----------------------------------------------------------------------------
// Single-bit error read by the cores, then found by the scrubber
// ----------------------------------------------------------------------------
// A core read returns the corrected data without an error flag or a
// recovery, raises TCM_CE and has the word written back, although the
// scrubber is off. The same bit is then flipped again, and with the scrubber
// enabled the word is corrected in the array and TCM_CE is raised. The
// filter check flips a check bit in place of a data bit.
void test_tcm_read_ce(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    bool     check = o.filter == "check";
    uint16_t word  = pick_word(o, 1);
    uint64_t data  = mix(o.seed + 5);
    set_scrub(s.h, false);
    s.ports.access({write_access(word, data)}, "the first store");
    commit_now(s.h);
    clear_status(s.h);
    Code before = s.tcm.peek(word);
    expect_stored(s.h, s.tcm, word, clean_code(data, word), "after the store");
    uint64_t data_mask  = check ? 0 : 1ull << pick_bit(o, 2, 64);
    uint8_t  check_mask = check ? uint8_t(1u << pick_bit(o, 2, 8)) : 0;
    s.tcm.flip(word, data_mask, check_mask);

    s.ports.access({read_access(word), read_access(word)}, "the reads of the flipped word");
    for (int c = 0; c < 2; ++c) {
      if (s.ports.reads(c).size() != 2) s.h.fail("core " + std::to_string(c) + " did not finish its reads");
      for (const ReadResult &r : s.ports.reads(c))
        if (r.error || r.data != data)
          s.h.fail("core " + std::to_string(c) + " read " + hex64(r.data) + (r.error ? " with error" : "") +
                   " from a word with one flipped bit, expected " + hex64(data));
    }
    s.h.run(20);
    expect_recoveries(s.h, 0, "after reads of a correctable word");
    uint64_t status = s.h.fault_status();
    s.h.note(std::string("TCM_CE after the core reads: ") + (status >> SRC_TCM_CE & 1 ? "set" : "clear"));
    expect_status(s.h, 1ull << SRC_TCM_CE, 0, "after reads of a correctable word");
    expect_stored(s.h, s.tcm, word, before, "after the core reads with the scrubber off");

    clear_status(s.h);
    s.tcm.flip(word, data_mask, check_mask);
    set_scrub(s.h, true);
    uint64_t from = s.h.now();
    if (s.h.run_until([&] { return s.tcm.peek(word) == before; }, SCRUB_LIMIT, "the scrub write-back"))
      s.h.note("scrubber corrected the word " + std::to_string(s.h.now() - from) + " cycles after it was enabled");
    s.h.run(20);
    expect_status(s.h, 1ull << SRC_TCM_CE, 0, "after the scrub write-back");
    expect_recoveries(s.h, 0, "after the scrub write-back");
  });
}

// ----------------------------------------------------------------------------
// Double-bit error read by the cores in lockstep
// ----------------------------------------------------------------------------
// Both cores see their error flag with the data as stored, TCM_RD starts one
// recovery, and the word, written in an earlier epoch, stays uncorrectable.
void test_tcm_read_ue(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    uint16_t word = pick_word(o, 3);
    uint64_t data = mix(o.seed + 7);
    uint64_t bits = two_bits(o, 4);
    set_scrub(s.h, false);
    s.ports.access({write_access(word, data)}, "the first store");
    commit_now(s.h);
    clear_status(s.h);
    s.tcm.flip(word, bits, 0);
    Code flipped = s.tcm.peek(word);

    s.ports.start({read_access(word)});
    wait_recovered(s.h, "an uncorrectable core read");
    for (int c = 0; c < 2; ++c) {
      const std::vector<ReadResult> &reads = s.ports.reads(c);
      if (reads.empty()) {
        s.h.fail("core " + std::to_string(c) + " got no read data before the recovery");
        continue;
      }
      if (!reads[0].error || reads[0].data != (data ^ bits))
        s.h.fail("core " + std::to_string(c) + " read " + hex64(reads[0].data) +
                 (reads[0].error ? " with error" : " without error") + ", expected " + hex64(data ^ bits) +
                 " with error");
    }
    expect_status(s.h, 1ull << SRC_TCM_RD, 1ull << SRC_TCM_UE, "after an uncorrectable core read");
    expect_recoveries(s.h, 1, "after an uncorrectable core read");
    expect_stored(s.h, s.tcm, word, flipped, "after the recovery");

    // Full store over it, committed, leaves a clean word
    s.ports.access({write_access(word, ~data)}, "the repairing store");
    commit_now(s.h);
    expect_stored(s.h, s.tcm, word, clean_code(~data, word), "after a full store over it");
  });
}

// ----------------------------------------------------------------------------
// Scrubber and an uncorrectable word
// ----------------------------------------------------------------------------
// The scrubber reports TCM_UE, which starts a recovery, and leaves the word
// as it is. A full store then repairs it and later passes stay quiet. With
// the filter persist the word is not repaired, and with a fault limit of 2
// the next pass ends in fail-stop.
void test_tcm_scrub_ue(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    bool     check   = o.filter == "check";
    bool     persist = o.filter == "persist";
    uint16_t word    = pick_word(o, 5);
    if (persist) s.h.apb_write(reg::FAULT_POLICY, (s.h.regs().value(reg::FAULT_POLICY) & ~FAULT_LIMIT_MASK) | 2);
    commit_now(s.h);
    clear_status(s.h);
    if (check) s.tcm.flip(word, 1ull << pick_bit(o, 6, 64), uint8_t(1u << pick_bit(o, 7, 8)));
    else s.tcm.flip(word, two_bits(o, 6), 0);
    Code flipped = s.tcm.peek(word);
    uint64_t from = s.h.now();
    if (!s.h.run_until([&] { return s.h.probe().discard || s.h.failstop(); }, SCRUB_LIMIT,
                       "a recovery from the scrubbed word"))
      return;
    s.h.note("recovery " + std::to_string(s.h.now() - from) + " cycles after the flip");
    wait_recovered(s.h, "the scrubbed word");
    expect_status(s.h, 1ull << SRC_TCM_UE, 0, "after the scrubber met an uncorrectable word");
    expect_recoveries(s.h, 1, "after the scrubber met an uncorrectable word");
    expect_stored(s.h, s.tcm, word, flipped, "after the scrubber met it");
    if (persist) {
      from = s.h.now();
      if (s.h.run_until([&] { return s.h.failstop(); }, SCRUB_LIMIT, "fail-stop on the next pass"))
        s.h.note("fail-stop " + std::to_string(s.h.now() - from) + " cycles after the first recovery ended");
      s.h.run(10);
      expect_status(s.h, 1ull << SRC_TCM_UE, 0, "in fail-stop");
      if (read_reg(s.h, reg::RECOVERY_COUNT) != 1) s.h.fail("a second recovery started at the fault limit");
      return;
    }

    uint64_t data = mix(o.seed + 9);
    s.ports.access({write_access(word, data)}, "the repairing store");
    commit_now(s.h);
    expect_stored(s.h, s.tcm, word, clean_code(data, word), "after a full store over it");
    clear_status(s.h);
    s.h.run(SCRUB_PASS);
    expect_status(s.h, 0, 0, "a scrub pass after the repair");
    expect_recoveries(s.h, 1, "a scrub pass after the repair");
  });
}

// ----------------------------------------------------------------------------
// Scrub write-back and a core store to the same word
// ----------------------------------------------------------------------------
// Each target word has a single flipped bit, and so has a marker word eight
// words below it. The scrubber's correction of the marker shows where the
// pass is, and a partial store to the target is then presented a little
// later, at a different delay for each target, so that the stores fall
// before, inside and after the scrub read and write-back of the target.
// Whatever the order, the target must end as the store merged into the
// corrected word, with clean check bits, TCM_CE and no recovery.
constexpr int COLLIDE_TARGETS = 12;
constexpr int MARKER_DISTANCE = 8;
constexpr int TARGET_SPACING  = 256;

void test_tcm_scrub_collide(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    Harness &h = s.h;
    // No timer close or periodic self-test during the pass
    h.apb_write(reg::EPOCH_TIMER, 2000000);
    h.apb_write(reg::SELFTEST_PERIOD, 0xffff);
    commit_now(h);
    clear_status(h);
    uint16_t base = uint16_t(0x2400 + pick_bit(o, 61, 256));
    std::vector<uint16_t> targets;
    std::vector<Code> committed;
    for (int k = 0; k < COLLIDE_TARGETS; ++k) {
      uint16_t target = uint16_t(base + k * TARGET_SPACING);
      uint16_t marker = uint16_t(target - MARKER_DISTANCE);
      targets.push_back(target);
      committed.push_back(s.tcm.peek(target));
      s.tcm.flip(marker, 1ull << pick_bit(o, 70 + k, 64), 0);
      s.tcm.flip(target, 1ull << pick_bit(o, 90 + k, 64), 0);
    }
    int between = 0;
    for (int k = 0; k < COLLIDE_TARGETS && !h.failed(); ++k) {
      uint16_t target = targets[size_t(k)];
      uint16_t marker = uint16_t(target - MARKER_DISTANCE);
      if (!h.run_until([&] { return s.tcm.peek(marker) == clean_code(0, marker); }, SCRUB_LIMIT,
                       "the scrub of marker word " + hex16(marker)))
        break;
      h.run(uint64_t(k % 8));
      uint64_t data   = mix(o.seed * 7 + uint64_t(k));
      uint8_t  strb   = partial_strobes(o, 110 + k);
      uint64_t merged = (committed[size_t(k)].data & ~strobe_mask(strb)) | (data & strobe_mask(strb));
      bool corrected_first = false;
      s.ports.start({write_access(target, data, strb)});
      h.run_until([&] {
        corrected_first |= s.tcm.peek(target) == committed[size_t(k)];
        return s.tcm.peek(target) == clean_code(merged, target) || h.failstop();
      }, 200, "the store to target word " + hex16(target));
      between += corrected_first;
      s.ports.run("the store to target word " + hex16(target));
      h.run(4);
      expect_stored(h, s.tcm, target, clean_code(merged, target), "after the store that met the scrub");
    }
    s.h.note(std::to_string(between) + " of " + std::to_string(COLLIDE_TARGETS) +
             " targets showed the scrubbed word before the store");
    h.run(20);
    expect_status(h, 1ull << SRC_TCM_CE, 0, "after the scrub collisions");
    expect_recoveries(h, 0, "after the scrub collisions");
  });
}

// ----------------------------------------------------------------------------
// Read-modify-write over a correctable word
// ----------------------------------------------------------------------------
// A partial store merges into the corrected old word, raises TCM_CE and
// stores a clean word.
void test_tcm_rmw_ce(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    bool     check = o.filter == "check";
    uint16_t word  = pick_word(o, 11);
    uint64_t old   = mix(o.seed + 12);
    uint64_t data  = mix(o.seed + 13);
    uint8_t  strb  = partial_strobes(o, 14);
    uint64_t merged = (old & ~strobe_mask(strb)) | (data & strobe_mask(strb));
    set_scrub(s.h, false);
    s.ports.access({write_access(word, old)}, "the first store");
    commit_now(s.h);
    clear_status(s.h);
    if (check) s.tcm.flip(word, 0, uint8_t(1u << pick_bit(o, 15, 8)));
    else s.tcm.flip(word, 1ull << pick_bit(o, 15, 64), 0);

    s.ports.access({write_access(word, data, strb), read_access(word)}, "the partial store");
    for (int c = 0; c < 2; ++c)
      for (const ReadResult &r : s.ports.reads(c))
        if (r.error || r.data != merged)
          s.h.fail("core " + std::to_string(c) + " read " + hex64(r.data) + (r.error ? " with error" : "") +
                   " after a partial store over a correctable word, expected " + hex64(merged));
    expect_stored(s.h, s.tcm, word, clean_code(merged, word), "after the partial store");
    s.h.run(10);
    expect_status(s.h, 1ull << SRC_TCM_CE, 0, "after a partial store over a correctable word");
    expect_recoveries(s.h, 0, "after a partial store over a correctable word");
  });
}

// ----------------------------------------------------------------------------
// Partial store over an uncorrectable word
// ----------------------------------------------------------------------------
// The merged word is stored with check bits 0 and 1 inverted and TCM_UE
// starts a recovery. With the filter logged the word was written earlier in
// the same epoch, so its undo entry is clean and the replay restores the
// word of the last commit. Otherwise the entry holds the uncorrectable word
// itself, and the replay writes it back as it was read and raises nothing.
void test_tcm_merge_ue(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    bool     logged = o.filter == "logged";
    uint16_t word   = pick_word(o, 21);
    uint64_t first  = mix(o.seed + 22);
    uint64_t data   = mix(o.seed + 23);
    uint8_t  strb   = partial_strobes(o, 24);
    uint64_t bits   = two_bits(o, 25);
    set_scrub(s.h, false);
    commit_now(s.h);
    clear_status(s.h);
    Code committed = s.tcm.peek(word);
    uint64_t old   = committed.data;
    if (logged) {
      s.ports.access({write_access(word, first)}, "the store before the flip");
      old = first;
    }
    s.tcm.flip(word, bits, 0);
    uint64_t merged = ((old ^ bits) & ~strobe_mask(strb)) | (data & strobe_mask(strb));
    Code poisoned   = {merged, uint8_t(secded_check(merged, word) ^ 0x03)};

    s.ports.start({write_access(word, data, strb)});
    if (!s.h.run_until([&] { return s.h.probe().discard || s.h.failstop(); }, 200, "the reaction to the merge"))
      return;
    expect_stored(s.h, s.tcm, word, poisoned, "when the recovery starts");
      wait_recovered(s.h, "the merge");
      expect_status(s.h, 1ull << SRC_TCM_UE, 0, "after a partial store over an uncorrectable word");
      expect_recoveries(s.h, 1, "after a partial store over an uncorrectable word");
    if (logged) expect_stored(s.h, s.tcm, word, committed, "after the undo replay");
    else expect_stored(s.h, s.tcm, word, {committed.data ^ bits, committed.check}, "after the undo replay");
  });
}

// ----------------------------------------------------------------------------
// Undo entries with a flipped bit
// ----------------------------------------------------------------------------
// A full store over a flipped word logs the word as read. An injected
// comparator alarm then starts a recovery whose replay writes the flipped
// word back unchanged, single or double error alike, and raises nothing
// for it.
void test_tcm_undo(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    bool     double_error = o.filter == "ue";
    uint16_t word         = pick_word(o, 31);
    uint64_t data         = mix(o.seed + 32);
    set_scrub(s.h, false);
    commit_now(s.h);
    clear_status(s.h);
    Code committed = s.tcm.peek(word);
    uint64_t bits  = double_error ? two_bits(o, 33) : 1ull << pick_bit(o, 33, 64);
    s.tcm.flip(word, bits, 0);

    s.ports.access({write_access(word, data)}, "the full store");
    expect_stored(s.h, s.tcm, word, clean_code(data, word), "after the full store");
    expect_status(s.h, double_error ? 0 : 1ull << SRC_TCM_CE, 0, "after the full store");
    clear_status(s.h);

    s.h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_CMP0);
    s.h.apb_write(reg::FCU_INJECT_LO, 0);
      wait_recovered(s.h, "the injected alarm");
    expect_status(s.h, 1ull << SRC_CMP0, 0, "after the replay");
      expect_recoveries(s.h, 1, "after the replay");
    expect_stored(s.h, s.tcm, word, {committed.data ^ bits, committed.check}, "after the replay");
  });
}

// ----------------------------------------------------------------------------
// Register copies
// ----------------------------------------------------------------------------
struct CfgField {
  const char *name;
  int         width;
  uint32_t    addr;    // register of bit 0, or the first of an array
  int         stride;  // bits per register of an array
};

// In the order of safe_cfg_t
const std::vector<CfgField> &cfg_fields() {
  static const std::vector<CfgField> fields = {
      {"scrub_en", 1, reg::CTRL, 0},
      {"skew", 2, reg::SKEW, 0},
      {"epoch_timer", 32, reg::EPOCH_TIMER, 0},
      {"fault_limit", 3, reg::FAULT_POLICY, 0},
      {"clear_epochs", 8, reg::FAULT_POLICY, 0},
      {"hw_bursts", 7, reg::CBUF_HW, 0},
      {"hw_beats", 10, reg::CBUF_HW, 0},
      {"undo_hw", 10, reg::UNDO_HW, 0},
      {"selftest_period", 16, reg::SELFTEST_PERIOD, 0},
      {"region_base", 8 * 28, reg::REGION_BASE, 28},
      {"region_limit", 8 * 28, reg::REGION_LIMIT, 28},
      {"region_en", 8, reg::REGION_EN, 0},
      {"react", 64 * 3, reg::FCU_REACT, 24},
      {"inject", 64, reg::FCU_INJECT_LO, 32},
      {"wdt_enable", 1, reg::WDT_CTRL, 0},
      {"wdt_min", 24, reg::WDT_WINDOW_MIN, 0},
      {"wdt_max", 24, reg::WDT_WINDOW_MAX, 0},
      {"clkmon_enable", 1, reg::CLKMON_CTRL, 0},
      {"clkmon_window", 16, reg::CLKMON_WINDOW, 0},
      {"clkmon_low", 24, reg::CLKMON_LOW, 0},
      {"clkmon_high", 24, reg::CLKMON_HIGH, 0},
  };
  return fields;
}

constexpr int REACT_FIELD  = 12;
constexpr int INJECT_FIELD = 13;
// Unused sources, whose reaction is log
constexpr int SPARE_SOURCE_FIRST = 24;
constexpr int SPARE_SOURCES      = 8;

bool force_copy(Harness &h, int copy, int field, int index, bool enable) {
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) {
    h.fail("no DPI scope TOP.hwd_tb_top, the register copies cannot be reached");
    return false;
  }
  svSetScope(scope);
  if (!tb_reg_force(copy, field, index, enable ? 1 : 0)) {
    h.fail("register copy force refused for field " + std::to_string(field) + " bit " + std::to_string(index));
    return false;
  }
  return true;
}

// Seeded bit of a field. Reaction and injection bits are taken from the
// spare sources, so that a flipped first copy changes nothing that runs.
int field_bit(const Options &o, int field, int salt) {
  const CfgField &f = cfg_fields()[size_t(field)];
  int spare         = SPARE_SOURCE_FIRST + pick_bit(o, salt, SPARE_SOURCES);
  if (field == REACT_FIELD) return spare * 3 + pick_bit(o, salt + 1, 3);
  if (field == INJECT_FIELD) return spare;
  return pick_bit(o, salt, f.width);
}

// Writes back the register that holds a field from the register model
void restore_field(Harness &h, int field, int index) {
  const CfgField &f = cfg_fields()[size_t(field)];
  uint32_t addr     = f.addr + (f.stride ? uint32_t(index / f.stride) * 4 : 0);
  uint32_t value    = h.regs().value(addr);
  if (addr == reg::CTRL) value &= ~(reg::CTRL_CLOSE_REQ | reg::CTRL_SELFTEST_REQ);
  h.apb_write(addr, value, 0xf, false);
}

int find_field(Harness &h, const std::string &name) {
  for (size_t k = 0; k < cfg_fields().size(); ++k)
    if (name == cfg_fields()[k].name) return int(k);
  h.fail("no configuration field " + name);
  return -1;
}

// One field of one copy held apart from the other: REG raises fail-stop by
// default. The filter is field:copy.
void test_reg_copy_failstop(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    size_t colon = o.filter.find(':');
    int    field = find_field(s.h, o.filter.substr(0, colon));
    int    copy  = colon == std::string::npos ? 1 : std::stoi(o.filter.substr(colon + 1));
    if (field < 0) return;
    s.h.assertions(false);
    s.h.release().mismatch(s.h.now());
    int index = field_bit(o, field, 41);
    if (!force_copy(s.h, copy, field, index, true)) return;
    uint64_t from = s.h.now();
    s.h.run_until([&] { return s.h.failstop(); }, 16, "fail-stop from the register copies");
    uint64_t latency = s.h.now() - from;
    s.h.note(std::string("field ") + cfg_fields()[size_t(field)].name + " bit " + std::to_string(index) +
             " of copy " + std::to_string(copy) + ": fail-stop seen " + std::to_string(latency) + " cycles after the force");
    s.h.run(10);
    force_copy(s.h, copy, field, index, false);
    if (!s.h.nmi()) s.h.fail("NMI low in fail-stop");
    if (s.h.pins_toggling(4)) s.h.fail("fail-safe pins still toggling in fail-stop");
    expect_status(s.h, 1ull << SRC_REG, 0, "after the register copies were forced apart");
    uint32_t first = read_reg(s.h, reg::FCU_FIRST);
    if (first != (FIRST_VALID | SRC_REG)) s.h.fail("FCU_FIRST reads " + hex64(first) + ", expected REG");
  }, true, default_footprint);
}

// Every field of both copies, one bit each, under the interrupt reaction.
// A held bit defeats the reload from the other copy, so REG is raised while
// it is forced, and the copy is reloaded after it. The register is written
// back from the model as well. Injection bits of either copy must inject
// nothing, because the outputs take the other copy while one copy's parity
// fails.
void test_reg_copy_sweep(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    Harness &h = s.h;
    uint32_t react_reg = reg::FCU_REACT + 4 * (SRC_REG / 8);
    uint32_t react     = h.regs().value(react_reg);
    uint32_t shift     = 4 * (SRC_REG % 8);
    h.apb_write(react_reg, (react & ~(7u << shift)) | uint32_t(REACT_IRQ) << shift);
    commit_now(h);
    clear_status(h);
    h.assertions(false);
    for (int copy = 1; copy >= 0 && !h.failed(); --copy) {
      for (int field = 0; field < int(cfg_fields().size()) && !h.failed(); ++field) {
        const CfgField &f = cfg_fields()[size_t(field)];
        int index         = field_bit(o, field, 50 + field);
        std::string what  = std::string(f.name) + " bit " + std::to_string(index) + " of copy " + std::to_string(copy);
        if (!force_copy(h, copy, field, index, true)) break;
        bool raised = h.run_until([&] { return h.irq(); }, 8, "the interrupt from " + what);
        h.run(4);
        force_copy(h, copy, field, index, false);
        h.run(2);
        if (copy == 0) restore_field(h, field, index);
        h.run(4);
        if (raised) expect_status(h, 1ull << SRC_REG, 0, "after " + what);
        uint32_t first = read_reg(h, reg::FCU_FIRST);
        if ((first & FIRST_VALID) == 0) h.fail("FCU_FIRST not valid after " + what);
        clear_status(h);
        h.run(8);
        expect_status(h, 0, 0, "after " + what + " was released and cleared");
        if (h.irq()) h.fail("interrupt still high after " + what + " was released and cleared");
        if (h.failstop() || !h.fence_open()) h.fail("fence closed after " + what);
      }
    }
    h.assertions(true);
  }, true, default_footprint);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct FaultsRegistrar {
  FaultsRegistrar() {
    auto &r              = test_registry();
    r["tcm_map"]         = test_tcm_map;
    r["tcm_read_ce"]     = test_tcm_read_ce;
    r["tcm_read_ue"]     = test_tcm_read_ue;
    r["tcm_scrub_ue"]    = test_tcm_scrub_ue;
    r["tcm_rmw_ce"]      = test_tcm_rmw_ce;
    r["tcm_scrub_collide"] = test_tcm_scrub_collide;
    r["tcm_merge_ue"]    = test_tcm_merge_ue;
    r["tcm_undo"]        = test_tcm_undo;
    r["reg_copy_failstop"] = test_reg_copy_failstop;
    r["reg_copy_sweep"]  = test_reg_copy_sweep;
  }
} faults_registrar;

}  // namespace
