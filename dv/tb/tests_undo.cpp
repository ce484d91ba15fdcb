// ============================================================================
// tests_undo.cpp  Undo replay, undo entry flips and compare self-test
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

constexpr int      BANK_ROWS      = 2048;
constexpr int      MACRO_W        = 39;
constexpr uint64_t MACRO_MASK     = (1ull << MACRO_W) - 1;
constexpr uint64_t RECOVERY_LIMIT = 6000;
constexpr uint64_t SCRUB_PASS     = 20000;

// Words outside the program's footprint
constexpr uint16_t FREE_LOW  = 0x1100;
constexpr uint16_t FREE_HIGH = 0x3fff;

// Words of the raw replay test, taken in turns: clean, one flipped data bit,
// two flipped data bits, one flipped check bit and one of each
constexpr int RAW_WORDS = 40;
constexpr int RAW_KINDS = 5;

// Logged words with a single-bit error that the scrubber meets around the
// recovery
constexpr int SCRUB_WORDS = 96;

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

int pick_bit(const Options &o, int salt, int width) { return int(mix(o.seed * 977 + uint64_t(salt)) % uint64_t(width)); }

// ----------------------------------------------------------------------------
// Stored TCM words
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

class TcmArray {
 public:
  explicit TcmArray(Harness &h) : h_(h) {
    scope_ = svGetScopeFromName("TOP.hwd_tb_top");
    if (!scope_) h_.fail("no DPI scope TOP.hwd_tb_top, the TCM cannot be reached");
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
    uint64_t l = uint64_t(low) & MACRO_MASK;
    uint64_t u = uint64_t(high) & MACRO_MASK;
    c.data     = l | u << MACRO_W;
    c.check    = uint8_t(u >> (64 - MACRO_W));
    return c;
  }

  // An uncorrectable result is announced to the release checker, as in the
  // fault tests
  void flip(uint16_t word, uint64_t data_mask, uint8_t check_mask) {
    if (!scope_) return;
    if (__builtin_popcountll(data_mask) + __builtin_popcount(check_mask) > 1) h_.release().mismatch(h_.now());
    uint64_t low  = data_mask & MACRO_MASK;
    uint64_t high = (data_mask >> MACRO_W | uint64_t(check_mask) << (64 - MACRO_W)) & MACRO_MASK;
    svSetScope(scope_);
    if (!tb_tcm_flip(bank_of(word), row_of(word), (long long)low, (long long)high))
      h_.fail("the TCM flip point is not available");
  }

 private:
  Harness &h_;
  svScope scope_ = nullptr;
};

// ----------------------------------------------------------------------------
// Full stores on both core ports
// ----------------------------------------------------------------------------
// Core 1 presents the same stores S cycles after core 0 and follows core 0's
// readies. A core put in reset drops what is left.
class Stores {
 public:
  explicit Stores(Harness &h) : h_(h) {}
  ~Stores() { h_.set_tcm_driver({}); }

  bool run(const std::vector<std::pair<uint16_t, uint64_t>> &stores, const std::string &what) {
    for (int c = 0; c < 2; ++c) {
      lane_[c].queue.assign(stores.begin(), stores.end());
      lane_[c].presenting = false;
      lane_[c].start      = h_.now() + (c ? uint64_t(h_.options.skew) : 0);
    }
    h_.set_tcm_driver([this](int core, CoreOut &out) { drive(core, out); });
    bool done = h_.run_until([&] { return (lane_[0].idle() && lane_[1].idle()) || h_.failstop(); }, 4000, what);
    h_.run(4);
    h_.set_tcm_driver({});
    return done;
  }

 private:
  struct Lane {
    std::deque<std::pair<uint16_t, uint64_t>> queue;
    bool     presenting = false;
    uint64_t start      = 0;
    uint64_t seen       = ~0ull;
    bool idle() const { return queue.empty() && !presenting; }
  };

  void observe(int c) {
    Lane &l                = lane_[c];
    const RecoveryProbe &p = h_.probe();
    if (p.cycle == l.seen) return;
    l.seen = p.cycle;
    if (!p.core_in[c].rst_n) {
      l.queue.clear();
      l.presenting = false;
      return;
    }
    if (!l.presenting || !p.core_out[c].tcm_req || !p.core_in[c].tcm_ready) return;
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
    if (!l.presenting && !l.queue.empty() && p.core_in[c].rst_n && !p.core_in[c].halt_req &&
        !p.core_out[c].halted)
      l.presenting = true;
    if (!l.presenting) return;
    out.tcm_req   = true;
    out.tcm_we    = true;
    out.tcm_addr  = l.queue.front().first;
    out.tcm_wdata = l.queue.front().second;
    out.tcm_wstrb = 0xff;
  }

  Harness &h_;
  std::array<Lane, 2> lane_;
};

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

void expect_status(Harness &h, uint64_t want, uint64_t allowed, const std::string &when) {
  uint64_t status = h.fault_status();
  if ((status & want) != want || (status & ~(want | allowed)))
    h.fail("fault status " + status_text(status) + " " + when + ", expected " + status_text(want) +
           (allowed ? " with at most " + status_text(allowed) + " beside it" : ""));
}

void expect_one_recovery(Harness &h, const std::string &when) {
  uint32_t recoveries = read_reg(h, reg::RECOVERY_COUNT);
  if (recoveries != 1) h.fail("RECOVERY_COUNT " + std::to_string(recoveries) + " " + when + ", expected 1");
  if (h.failstop()) h.fail("fail-stop " + when);
}

bool recover_now(Harness &h, const std::string &what) {
  h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_CMP0);
  h.apb_write(reg::FCU_INJECT_LO, 0);
  bool started = h.run_until([&] { return h.probe().discard || h.failstop(); }, RECOVERY_LIMIT,
                             "the recovery after " + what);
  if (!started || h.failstop()) return false;
  h.run(20);
  return h.run_until([&] { return h.fence_open() && !h.in_selftest(); }, RECOVERY_LIMIT,
                     "the fence reopening after " + what);
}

// Every free word against the expected image, the first few differences
// reported
void expect_image(Harness &h, TcmArray &tcm, const std::function<Code(uint16_t)> &expected,
                  const std::string &when) {
  int wrong = 0;
  for (uint32_t word = FREE_LOW; word <= FREE_HIGH; ++word) {
    Code want = expected(uint16_t(word));
    Code got  = tcm.peek(uint16_t(word));
    if (got != want && wrong++ < 4)
      h.fail("word " + hex16(word) + " holds " + text(got) + " " + when + ", expected " + text(want));
  }
  if (wrong > 4) h.fail(std::to_string(wrong) + " words differ from the expected image " + when);
}

// Short program to its end, then the body drives the TCM ports directly
void undo_run(const Options &o, int argc, char **argv, Failures &failures,
              const std::function<void(Harness &, TcmArray &, Stores &)> &body) {
  ProgramConfig program;
  program.seed       = o.seed;
  program.ops        = o.cycles ? uint32_t(o.cycles) : 1500;
  program.cold_words = LARGE_FOOTPRINT;
  RigConfig rig_config;
  rig_config.program               = program;
  rig_config.system.memory_latency = 1;
  rig_config.system.device_latency = 1;
  rig_config.system.write_latency  = 1;
  DirectRig rig(rig_config);
  std::string error = rig.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  Expected expected = rig.expected();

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
    Stores   stores(h);
    if (!h.failed()) body(h, tcm, stores);
  }
  h.set_tcm_driver({});
  if (!h.failstop() && !h.failed()) h.finish(expected, false);
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Replay of raw old words
// ----------------------------------------------------------------------------
// Words committed with known data take single and double errors, full
// stores then replace them, and a recovery replays the log. Every word must
// be back exactly as it was before the stores, flipped bits included, and
// neither the stores nor the replay may report anything.
void test_undo_raw(const Options &o, int argc, char **argv, Failures &failures) {
  undo_run(o, argc, argv, failures, [&](Harness &h, TcmArray &tcm, Stores &stores) {
    uint16_t base = uint16_t(FREE_LOW + mix(o.seed * 5 + 1) % (FREE_HIGH - FREE_LOW - 4 * RAW_WORDS));
    std::vector<uint16_t> words;
    std::vector<Code>     before;
    std::vector<std::pair<uint16_t, uint64_t>> first, second;
    for (int k = 0; k < RAW_WORDS; ++k) {
      uint16_t word = uint16_t(base + 3 * k);
      words.push_back(word);
      first.push_back({word, mix(o.seed * 11 + uint64_t(k))});
      second.push_back({word, mix(o.seed * 13 + uint64_t(k))});
    }
    set_scrub(h, false);
    stores.run(first, "the stores of the committed words");
    commit_now(h);
    clear_status(h);

    for (int k = 0; k < RAW_WORDS; ++k) {
      Code     code  = clean_code(first[size_t(k)].second, words[size_t(k)]);
      int      kind  = k % RAW_KINDS;
      int      one   = pick_bit(o, 100 + k, 64);
      int      other = (one + 1 + pick_bit(o, 200 + k, 63)) % 64;
      uint64_t data  = kind == 1 || kind == 4 ? 1ull << one : kind == 2 ? 1ull << one | 1ull << other : 0;
      uint8_t  check = kind == 3 || kind == 4 ? uint8_t(1u << pick_bit(o, 300 + k, 8)) : 0;
      tcm.flip(words[size_t(k)], data, check);
      before.push_back({code.data ^ data, uint8_t(code.check ^ check)});
    }
    stores.run(second, "the full stores over the flipped words");
    h.run(10);
    uint64_t store_status = h.fault_status();
    if (store_status & (1ull << SRC_TCM_UE | 1ull << SRC_UNDO_UE))
      h.fail("fault status " + status_text(store_status) + " after the full stores");
    clear_status(h);

    if (!recover_now(h, "the injected alarm")) return;
    expect_status(h, 1ull << SRC_CMP0, 0, "after the replay of the raw words");
    expect_one_recovery(h, "after the replay of the raw words");
    expect_image(h, tcm, [&](uint16_t word) {
      for (size_t k = 0; k < words.size(); ++k)
        if (words[k] == word) return before[k];
      return clean_code(0, word);
    }, "after the replay of the raw words");
  });
}

// ----------------------------------------------------------------------------
// Scrub write-backs around the replay
// ----------------------------------------------------------------------------
// Words stored in the open epoch take a single-bit error, and the recovery
// starts once the scrubber has written back the first of them, so that
// write-backs of logged words are in flight when the recovery begins. The
// final image must equal that of a fault-free run, in which the replay
// leaves every word as initialized.
void test_undo_scrub(const Options &o, int argc, char **argv, Failures &failures) {
  undo_run(o, argc, argv, failures, [&](Harness &h, TcmArray &tcm, Stores &stores) {
    uint16_t base = uint16_t(FREE_LOW + mix(o.seed * 7 + 3) % (FREE_HIGH - FREE_LOW - SCRUB_WORDS));
    std::vector<std::pair<uint16_t, uint64_t>> writes;
    for (int k = 0; k < SCRUB_WORDS; ++k) writes.push_back({uint16_t(base + k), mix(o.seed * 17 + uint64_t(k))});
    set_scrub(h, false);
    commit_now(h);
    clear_status(h);
    stores.run(writes, "the stores of the logged words");
    for (int k = 0; k < SCRUB_WORDS; ++k) tcm.flip(uint16_t(base + k), 1ull << pick_bit(o, 400 + k, 64), 0);

    set_scrub(h, true);
    const auto &first = writes.front();
    if (!h.run_until([&] { return tcm.peek(first.first) == clean_code(first.second, first.first); }, SCRUB_PASS,
                     "the scrub of the first logged word"))
      return;
    h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_CMP0);
    h.apb_write(reg::FCU_INJECT_LO, 0);
    int scrubbed = -1;
    if (!h.run_until([&] { return h.probe().discard || h.failstop(); }, RECOVERY_LIMIT, "the recovery start"))
      return;
    for (int k = 0; k < SCRUB_WORDS; ++k)
      if (tcm.peek(writes[size_t(k)].first) == clean_code(writes[size_t(k)].second, writes[size_t(k)].first))
        scrubbed = k;
    std::printf("%d of %d logged words scrubbed when the recovery started\n", scrubbed + 1, SCRUB_WORDS);
    if (scrubbed + 1 >= SCRUB_WORDS) h.fail("the scrubber passed every logged word before the recovery");
    h.run(20);
    h.run_until([&] { return h.fence_open() && !h.in_selftest(); }, RECOVERY_LIMIT, "the fence reopening");
    set_scrub(h, false);
    expect_status(h, 1ull << SRC_CMP0, 1ull << SRC_TCM_CE, "after the recovery");
    expect_one_recovery(h, "after the recovery");
    expect_image(h, tcm, [](uint16_t word) { return clean_code(0, word); }, "after the recovery");
  });
}

// ----------------------------------------------------------------------------
// Undo entries with flipped bits
// ----------------------------------------------------------------------------
// Full stores over committed words fill the log in store order, and one
// entry then takes one or two flipped bits anywhere in its 94 bits. A
// single flip is corrected by the replay, which raises TCM_CE and restores
// every word. A double flip stops the block on UNDO_UE, and that entry's
// word keeps the stored data.
constexpr int ENTRY_WORDS = 16;
constexpr int ENTRY_W     = 94;

bool flip_entry(Harness &h, int index, int position) {
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) {
    h.fail("no DPI scope TOP.hwd_tb_top, the undo log cannot be reached");
    return false;
  }
  svSetScope(scope);
  if (!tb_undo_flip(index, position)) {
    h.fail("the undo log flip point is not available");
    return false;
  }
  return true;
}

void test_undo_entry(const Options &o, int argc, char **argv, Failures &failures) {
  undo_run(o, argc, argv, failures, [&](Harness &h, TcmArray &tcm, Stores &stores) {
    bool     double_error = o.filter == "ue";
    uint16_t base = uint16_t(FREE_LOW + mix(o.seed * 3 + 5) % (FREE_HIGH - FREE_LOW - 2 * ENTRY_WORDS));
    std::vector<std::pair<uint16_t, uint64_t>> first, second;
    for (int k = 0; k < ENTRY_WORDS; ++k) {
      uint16_t word = uint16_t(base + 2 * k);
      first.push_back({word, mix(o.seed * 19 + uint64_t(k))});
      second.push_back({word, mix(o.seed * 23 + uint64_t(k))});
    }
    set_scrub(h, false);
    stores.run(first, "the stores of the committed words");
    commit_now(h);
    clear_status(h);
    stores.run(second, "the stores that fill the log");
    h.run(10);
    if (h.probe().undo_count != uint32_t(ENTRY_WORDS)) {
      h.fail("undo count " + std::to_string(h.probe().undo_count) + " after " + std::to_string(ENTRY_WORDS) +
             " stores to fresh words");
      return;
    }

    int entry = pick_bit(o, 500, ENTRY_WORDS);
    int one   = pick_bit(o, 501, ENTRY_W);
    int other = (one + 1 + pick_bit(o, 502, ENTRY_W - 1)) % ENTRY_W;
    if (!flip_entry(h, entry, one)) return;
    if (double_error) {
      h.release().mismatch(h.now());
      if (!flip_entry(h, entry, other)) return;
    }
    std::printf("entry %d, bit %d%s\n", entry, one, double_error ? (", bit " + std::to_string(other)).c_str() : "");

    h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_CMP0);
    h.apb_write(reg::FCU_INJECT_LO, 0);
    if (double_error) {
      h.run_until([&] { return h.failstop(); }, RECOVERY_LIMIT, "fail-stop from the uncorrectable undo entry");
      h.run(10);
      expect_status(h, 1ull << SRC_CMP0 | 1ull << SRC_UNDO_UE, 0, "after the replay of the flipped entry");
      if (!h.nmi()) h.fail("o_nmi low in fail-stop");
    } else {
      h.run_until([&] { return h.probe().discard || h.failstop(); }, RECOVERY_LIMIT, "the recovery");
      h.run(20);
      h.run_until([&] { return h.fence_open() && !h.in_selftest(); }, RECOVERY_LIMIT, "the fence reopening");
      expect_status(h, 1ull << SRC_CMP0 | 1ull << SRC_TCM_CE, 0, "after the replay of the flipped entry");
      expect_one_recovery(h, "after the replay of the flipped entry");
    }
    h.run_until([&] { return h.probe().undo_count == 0; }, RECOVERY_LIMIT, "the end of the replay");
    for (int k = 0; k < ENTRY_WORDS; ++k) {
      uint16_t word = first[size_t(k)].first;
      Code     want = double_error && k == entry ? clean_code(second[size_t(k)].second, word)
                                                 : clean_code(first[size_t(k)].second, word);
      Code     got  = tcm.peek(word);
      if (got != want)
        h.fail("word " + hex16(word) + " of entry " + std::to_string(k) + " holds " + text(got) +
               " after the replay, expected " + text(want));
    }
  });
}

// ----------------------------------------------------------------------------
// TCM check-bit compare stuck at agree
// ----------------------------------------------------------------------------
// The compare of every bank is held at agree from a self-test window on. The
// next self-test must fail and stop the block with SELFTEST.
void test_tcm_compare_stuck(const Options &o, int argc, char **argv, Failures &failures) {
  std::vector<std::string> words(argv, argv + argc);
  words.push_back("+tb_stuck_tcm_compare");
  words.push_back("+tb_stuck_after=1000");
  std::vector<char *> args;
  for (auto &word : words) args.push_back(word.data());

  ProgramConfig program;
  program.seed       = o.seed;
  program.ops        = o.cycles ? uint32_t(o.cycles) : 20000;
  program.cold_words = LARGE_FOOTPRINT;
  SubordinateConfig system;
  system.seed = o.seed;
  Harness h(o, program, system, int(args.size()), args.data());
  power_up(h);
  if (h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                  "start-up with the fence open")) {
    h.assertions(false);
    uint64_t start = h.now();
    if (h.run_until([&] { return h.failstop(); }, 4096 + 2000, "fail-stop")) {
      std::printf("fail-stop %llu cycles after start-up\n", (unsigned long long)(h.now() - start));
      h.run(50);
      uint64_t status = h.fault_status();
      if (status != 1ull << SRC_SELFTEST) h.fail("fault status " + status_text(status) + ", expected SELFTEST alone");
      if (!h.nmi()) h.fail("o_nmi low after fail-stop");
      h.check_no_corruption();
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

struct UndoRegistrar {
  UndoRegistrar() {
    auto &r                = test_registry();
    r["undo_raw"]          = test_undo_raw;
    r["undo_scrub"]        = test_undo_scrub;
    r["undo_entry"]        = test_undo_entry;
    r["tcm_compare_stuck"] = test_tcm_compare_stuck;
  }
} undo_registrar;

}  // namespace
