// ============================================================================
// tests_tcm3.cpp  TCM faults after the compare tap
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

constexpr int      BANK_ROWS         = 2048;
constexpr int      MACRO_W           = 39;
constexpr uint64_t MACRO_MASK        = (1ull << MACRO_W) - 1;
constexpr uint32_t FAULT_COUNT_SHIFT = 8;
constexpr uint32_t FAULT_COUNT_MASK  = 7;
constexpr uint64_t RECOVERY_LIMIT    = 6000;
constexpr uint64_t SCRUB_LIMIT       = 40000;

// Words outside the program's footprint, and a window inside them in which
// an address bit below 12 stays inside the window
constexpr uint16_t FREE_LOW    = 0x1100;
constexpr uint16_t FREE_HIGH   = 0x3fff;
constexpr uint16_t WINDOW_LOW  = 0x2000;
constexpr int      WINDOW_BITS = 12;

// Force points of the testbench, in its numbering
enum StickPoint {
  STICK_DATA_DECODER = 0,
  STICK_COPY_DECODER = 1,
  STICK_PENDING      = 2,
  STICK_SCRUB_DATA   = 3,
  STICK_SCRUB_COPY   = 4,
  STICK_WRITE_ENABLE = 5,
  STICK_STROBE       = 6,
  STICK_ADDRESS      = 7,
};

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
// Stored words and force points
// ----------------------------------------------------------------------------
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

class Dut {
 public:
  explicit Dut(Harness &h) : h_(h) {
    scope_ = svGetScopeFromName("TOP.hwd_tb_top");
    if (!scope_) h_.fail("no DPI scope TOP.hwd_tb_top");
  }

  Code peek(uint16_t word) {
    long long low = 0, high = 0;
    Code c;
    if (!scope_) return c;
    svSetScope(scope_);
    if (!tb_tcm_peek(bank_of(word), row_of(word), &low, &high)) {
      h_.fail("the TCM peek point is not available");
      return c;
    }
    uint64_t l = uint64_t(low) & MACRO_MASK, hi = uint64_t(high) & MACRO_MASK;
    c.data  = l | hi << MACRO_W;
    c.check = uint8_t(hi >> (64 - MACRO_W));
    return c;
  }

  void flip(uint16_t word, uint64_t data_mask, uint8_t check_mask) {
    if (!scope_) return;
    uint64_t low  = data_mask & MACRO_MASK;
    uint64_t high = (data_mask >> MACRO_W | uint64_t(check_mask) << (64 - MACRO_W)) & MACRO_MASK;
    svSetScope(scope_);
    if (!tb_tcm_flip(bank_of(word), row_of(word), (long long)low, (long long)high))
      h_.fail("the TCM flip point is not available");
  }

  // A point that starts a recovery is announced to the release checker, as
  // any other fault is
  void stick(int point, int bit, bool value, bool on) {
    if (!scope_) return;
    if (on) h_.release().mismatch(h_.now());
    svSetScope(scope_);
    if (!tb_tcm_stick(point, bit, value, on)) h_.fail("TCM force point " + std::to_string(point) + " not available");
  }

 private:
  Harness &h_;
  svScope scope_ = nullptr;
};

// ----------------------------------------------------------------------------
// Directed accesses on core 0's port, with core 1 S cycles behind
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

  bool access(const std::vector<Access> &accesses, const std::string &what) {
    start(accesses);
    bool done = run(what);
    h_.run(4);
    return done;
  }

  const std::vector<ReadResult> &reads(int core) const { return lane_[core].reads; }

 private:
  void observe(int c) {
    Lane &l                = lane_[c];
    const RecoveryProbe &p = h_.probe();
    if (p.cycle == l.seen) return;
    l.seen             = p.cycle;
    const CoreIn  &in  = p.core_in[c];
    const CoreOut &out = p.core_out[c];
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
uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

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

// Every bit of want set, and nothing outside want and allowed
void expect_status(Harness &h, uint64_t want, uint64_t allowed, const std::string &when) {
  uint64_t status = h.fault_status();
  if ((status & want) != want || (status & ~(want | allowed)))
    h.fail("fault status " + status_text(status) + " " + when + ", expected " + status_text(want) +
           (allowed ? " with at most " + status_text(allowed) + " beside it" : ""));
}

void expect_recoveries(Harness &h, uint32_t want, const std::string &when) {
  uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
  uint32_t count      = read_reg(h, reg::STATUS) >> FAULT_COUNT_SHIFT & FAULT_COUNT_MASK;
  if (recoveries != want || count != want)
    h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + " and fault count " + std::to_string(count) + " " +
           when + ", expected " + std::to_string(want));
  if (h.failstop()) h.fail("fail-stop " + when);
}

void expect_stored(Harness &h, Dut &dut, uint16_t word, const Code &want, const std::string &when) {
  Code got = dut.peek(word);
  if (got != want) h.fail("word " + hex16(word) + " holds " + text(got) + " " + when + ", expected " + text(want));
}

// Runs until a recovery starts, which the caller has just caused
bool recovery_started(Harness &h, const std::string &what) {
  return h.run_until([&] { return h.probe().discard || h.failstop(); }, RECOVERY_LIMIT, "a recovery from " + what) &&
         !h.failstop();
}

bool reopened(Harness &h, const std::string &what) {
  h.run(20);
  return h.run_until([&] { return h.fence_open() && !h.in_selftest(); }, RECOVERY_LIMIT,
                     "the fence reopening after " + what);
}

// Bit of a named field in core_out_t
int output_bit(Harness &h, const std::string &name) {
  for (int bit = 0; bit < CORE_OUT_W; ++bit) {
    CoreOut o;
    if (flip_core_out(o, bit) == name) return bit;
  }
  h.fail("no output field " + name);
  return 0;
}

struct Scene {
  Harness &h;
  Dut &dut;
  Ports &ports;
  const Options &o;
};

// Short program to its end, then the body drives the TCM port directly, and
// the run closes with the program's own checks
void fault_run(const Options &o, int argc, char **argv, Failures &failures,
               const std::function<void(Scene &)> &body) {
  ProgramConfig program;
  program.seed          = o.seed;
  program.ops           = o.cycles ? uint32_t(o.cycles) : 1500;
  program.cold_words    = LARGE_FOOTPRINT;
  Expected expected     = reference_run(program, failures);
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
    Dut dut(h);
    Ports ports(h);
    Scene scene{h, dut, ports, o};
    if (!h.failed()) body(scene);
  }
  h.set_tcm_driver({});
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// Seeded word in the window, aligned to bank 0 of its half
uint16_t pick_word(const Options &o, int salt) {
  return uint16_t((WINDOW_LOW + mix(o.seed * 131 + uint64_t(salt)) % (1u << WINDOW_BITS)) & ~3u);
}

int pick(const Options &o, int salt, int range) { return int(mix(o.seed * 977 + uint64_t(salt)) % uint64_t(range)); }

// Every free word still holds what it held before, which catches a write
// that landed at a wrong address
void expect_free_words(Scene &s, const std::vector<std::pair<uint16_t, Code>> &known, const std::string &when) {
  int wrong = 0;
  for (uint32_t word = FREE_LOW; word <= FREE_HIGH && wrong < 4; ++word) {
    Code want = clean_code(0, uint16_t(word));
    for (const auto &k : known)
      if (k.first == word) want = k.second;
    Code got = s.dut.peek(uint16_t(word));
    if (got != want) {
      ++wrong;
      s.h.fail("word " + hex16(word) + " holds " + text(got) + " " + when + ", expected " + text(want));
    }
  }
}

// ----------------------------------------------------------------------------
// Decoder outputs and the pending-write register
// ----------------------------------------------------------------------------
// One decoder output bit is held at the inverse of the stored bit while two
// byte stores to other bytes of one word follow each other at once. The
// second store merges into the first through the pending-write register. The
// data and check paths then disagree, the word is marked uncorrectable,
// TCM_UE starts a recovery and the replay restores the committed word.
void test_tcm_stick_decoder(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    int      point = o.filter == "copy" ? STICK_COPY_DECODER : STICK_DATA_DECODER;
    uint16_t word  = pick_word(o, 1);
    uint64_t old   = mix(o.seed + 2);
    int      byte  = pick(o, 3, 8);
    int      bit   = byte * 8 + pick(o, 4, 8);
    uint8_t  first = uint8_t(1u << ((byte + 1) % 8));
    uint8_t  next  = uint8_t(1u << ((byte + 2) % 8));
    set_scrub(s.h, false);
    s.ports.access({write_access(word, old)}, "the committed store");
    commit_now(s.h);
    clear_status(s.h);
    Code committed = s.dut.peek(word);

    s.dut.stick(point, bit, !(old >> bit & 1), true);
    s.ports.start({write_access(word, mix(o.seed + 5), first), write_access(word, mix(o.seed + 6), next)});
    bool started = recovery_started(s.h, "a stuck decoder bit");
    s.dut.stick(point, bit, false, false);
    if (!started || !reopened(s.h, "a stuck decoder bit")) return;
    expect_status(s.h, 1ull << SRC_TCM_UE, 0, "after byte stores through a stuck decoder");
    expect_recoveries(s.h, 1, "after byte stores through a stuck decoder");
    expect_stored(s.h, s.dut, word, committed, "after the recovery");
  });
}

// A data bit of the pending-write register is held at the inverse of the
// merged bit. The second byte store takes its old word from the register,
// and both paths correct the bit in their own decoders, so TCM_CE is raised
// and the word is stored clean with both stores in it. No recovery starts.
void test_tcm_stick_pending(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    uint16_t word   = pick_word(o, 11);
    uint64_t old    = mix(o.seed + 12);
    int      byte   = pick(o, 13, 8);
    int      bit    = byte * 8 + pick(o, 14, 8);
    uint8_t  first  = uint8_t(1u << ((byte + 1) % 8));
    uint8_t  next   = uint8_t(1u << ((byte + 2) % 8));
    uint64_t data1  = mix(o.seed + 15);
    uint64_t data2  = mix(o.seed + 16);
    uint64_t merged = (old & ~strobe_mask(first)) | (data1 & strobe_mask(first));
    merged          = (merged & ~strobe_mask(next)) | (data2 & strobe_mask(next));
    set_scrub(s.h, false);
    s.ports.access({write_access(word, old)}, "the committed store");
    commit_now(s.h);
    clear_status(s.h);

    s.dut.stick(STICK_PENDING, bit, !(old >> bit & 1), true);
    s.ports.access({write_access(word, data1, first), write_access(word, data2, next)}, "the byte stores");
    s.dut.stick(STICK_PENDING, bit, false, false);
    s.ports.access({read_access(word)}, "the read-back");
    for (int c = 0; c < 2; ++c)
      for (const ReadResult &r : s.ports.reads(c))
        if (r.error || r.data != merged)
          s.h.fail("core " + std::to_string(c) + " read " + hex64(r.data) + (r.error ? " with error" : "") +
                   ", expected " + hex64(merged));
    s.h.run(20);
    expect_status(s.h, 1ull << SRC_TCM_CE, 0, "after byte stores through a stuck pending-write bit");
    expect_recoveries(s.h, 0, "after byte stores through a stuck pending-write bit");
    expect_stored(s.h, s.dut, word, clean_code(merged, word), "after the byte stores");
  });
}

// One decoder output bit is held at 1 in scrub reads alone, for one cycle at
// a time, until a recovery starts. A scrub of a word that holds a 0 there
// makes the paths disagree, the write-back is dropped and TCM_UE starts one
// recovery. No word changes.
constexpr int SCRUB_TRIES = 200;

void test_tcm_stick_scrub(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    int point = o.filter == "copy" ? STICK_SCRUB_COPY : STICK_SCRUB_DATA;
    int bit   = pick(o, 21, 64);
    set_scrub(s.h, false);
    commit_now(s.h);
    clear_status(s.h);

    set_scrub(s.h, true);
    bool caught = false;
    for (int k = 0; k < SCRUB_TRIES && !caught && !s.h.failed(); ++k) {
      s.dut.stick(point, bit, true, true);
      s.h.run(1);
      s.dut.stick(point, bit, false, false);
      for (int cycle = 0; cycle < 40 && !caught; ++cycle) {
        s.h.run(1);
        caught = s.h.probe().discard || s.h.failstop();
      }
    }
    set_scrub(s.h, false);
    if (!caught) s.h.fail("no recovery after " + std::to_string(SCRUB_TRIES) + " stuck scrub reads");
    if (!caught || !reopened(s.h, "a stuck scrub bit")) return;
    expect_status(s.h, 1ull << SRC_TCM_UE, 0, "after a stuck scrub bit");
    expect_recoveries(s.h, 1, "after a stuck scrub bit");
    expect_free_words(s, {}, "after a stuck scrub bit");
  });
}

// ----------------------------------------------------------------------------
// Core 0's request inside the controller
// ----------------------------------------------------------------------------
// The write enable, one strobe or one address bit of core 0's request is
// held wrong for one access. The filter names the point: we0 turns a store
// into a load, we1 a load into a store, strobe and address change a store.
// TCM_REQ starts a recovery, and no free word was written.
void test_tcm_request(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    uint16_t word = pick_word(o, 31);
    uint64_t old  = mix(o.seed + 32);
    uint64_t data = mix(o.seed + 33);
    uint8_t  strb = uint8_t(0x0f << pick(o, 34, 5));
    set_scrub(s.h, false);
    s.ports.access({write_access(word, old)}, "the committed store");
    commit_now(s.h);
    clear_status(s.h);
    Code committed = s.dut.peek(word);

    Access access = write_access(word, data, strb);
    int    point  = STICK_ADDRESS, bit = pick(o, 35, WINDOW_BITS);
    bool   value  = !(word >> bit & 1);
    if (o.filter == "we0" || o.filter == "we1") {
      point = STICK_WRITE_ENABLE;
      bit   = 0;
      value = o.filter == "we1";
      if (value) access = read_access(word);
    } else if (o.filter == "strobe") {
      point = STICK_STROBE;
      bit   = pick(o, 36, 8);
      value = !(strb >> bit & 1);
    }
    s.dut.stick(point, bit, value, true);
    s.ports.start({access});
    bool started = recovery_started(s.h, "a wrong request bit");
    s.dut.stick(point, bit, false, false);
    if (!started || !reopened(s.h, "a wrong request bit")) return;
    // Core 0 decodes the load data of a store taken as a load, or of a
    // wrong word, with its own address and may flag it
    uint64_t allowed = point == STICK_ADDRESS || o.filter == "we0" ? 1ull << SRC_TCM_RD : 0;
    expect_status(s.h, 1ull << SRC_TCM_REQ, allowed, "after a wrong request bit");
    expect_recoveries(s.h, 1, "after a wrong request bit");
    expect_free_words(s, {{word, committed}}, "after a wrong request bit");
  });
}

// ----------------------------------------------------------------------------
// Single-bit errors found by core reads
// ----------------------------------------------------------------------------
// With the scrubber off, four words in four banks of one half each get one
// flipped bit, two in the data and two in the check bits, and are read back
// to back. The cores read the right data, TCM_CE is raised, every word is
// repaired in the array and no recovery starts.
void test_tcm_read_repair(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    uint16_t base = pick_word(o, 41);
    std::vector<uint16_t> words;
    std::vector<uint64_t> data;
    std::vector<Access> stores, loads;
    for (int k = 0; k < 4; ++k) {
      words.push_back(uint16_t(base + k));
      data.push_back(mix(o.seed * 3 + uint64_t(k)));
      stores.push_back(write_access(words.back(), data.back()));
      loads.push_back(read_access(words.back()));
    }
    set_scrub(s.h, false);
    s.ports.access(stores, "the stores");
    commit_now(s.h);
    clear_status(s.h);
    for (int k = 0; k < 4; ++k) {
      if (k < 2) s.dut.flip(words[size_t(k)], 1ull << pick(o, 42 + k, 64), 0);
      else s.dut.flip(words[size_t(k)], 0, uint8_t(1u << pick(o, 42 + k, 8)));
    }

    s.ports.access(loads, "the loads of the flipped words");
    for (int c = 0; c < 2; ++c) {
      const std::vector<ReadResult> &reads = s.ports.reads(c);
      if (reads.size() != words.size()) s.h.fail("core " + std::to_string(c) + " finished only part of the loads");
      for (size_t k = 0; k < reads.size(); ++k)
        if (reads[k].error || reads[k].data != data[k])
          s.h.fail("core " + std::to_string(c) + " read " + hex64(reads[k].data) +
                   (reads[k].error ? " with error" : "") + " from word " + hex16(words[k]) + ", expected " +
                   hex64(data[k]));
    }
    s.h.run(20);
    expect_status(s.h, 1ull << SRC_TCM_CE, 0, "after loads of correctable words");
    expect_recoveries(s.h, 0, "after loads of correctable words");
    for (size_t k = 0; k < words.size(); ++k)
      expect_stored(s.h, s.dut, words[k], clean_code(data[k], words[k]), "after the loads with the scrubber off");
  });
}

// A word written in the open epoch gets a flipped bit and is read, which
// queues its write-back, and a flipped output of core 1 in the next cycle
// starts a recovery. The replay must leave the committed word, and the
// program's images must equal the fault-free run.
void test_tcm_repair_recovery(const Options &o, int argc, char **argv, Failures &failures) {
  fault_run(o, argc, argv, failures, [&](Scene &s) {
    uint16_t word = pick_word(o, 51);
    uint64_t old  = mix(o.seed + 52);
    uint64_t data = mix(o.seed + 53);
    int      bit  = output_bit(s.h, "rest_ready");
    set_scrub(s.h, false);
    s.ports.access({write_access(word, old)}, "the committed store");
    commit_now(s.h);
    clear_status(s.h);
    Code committed = s.dut.peek(word);
    s.ports.access({write_access(word, data)}, "the logged store");
    s.dut.flip(word, 1ull << pick(o, 54, 64), 0);

    s.ports.start({read_access(word)});
    bool loaded = s.h.run_until(
        [&] {
          const RecoveryProbe &p = s.h.probe();
          if (!(p.core_out[0].tcm_req && p.core_in[0].tcm_ready)) return false;
          s.h.flip_output(1, bit, s.h.now() + 1);
          return true;
        },
        200, "the load of the flipped word");
    if (!loaded || !recovery_started(s.h, "the flipped output") || !reopened(s.h, "the flipped output")) return;
    expect_status(s.h, 1ull << SRC_TCM_CE, 1ull << SRC_CMP0 | 1ull << SRC_CMP1, "after the load and the recovery");
    expect_recoveries(s.h, 1, "after the load and the recovery");
    expect_stored(s.h, s.dut, word, committed, "after the recovery");
  });
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct Tcm3Registrar {
  Tcm3Registrar() {
    auto &r                   = test_registry();
    r["tcm_stick_decoder"]    = test_tcm_stick_decoder;
    r["tcm_stick_pending"]    = test_tcm_stick_pending;
    r["tcm_stick_scrub"]      = test_tcm_stick_scrub;
    r["tcm_request"]          = test_tcm_request;
    r["tcm_read_repair"]      = test_tcm_read_repair;
    r["tcm_repair_recovery"]  = test_tcm_repair_recovery;
  }
} tcm3_registrar;

}  // namespace
