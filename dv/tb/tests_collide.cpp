// ============================================================================
// tests_collide.cpp  Collision and ordering tests
// ============================================================================

#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "harness.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr int      TCM_WORDS_ALL = 16384;
constexpr uint64_t FAR_LIMIT     = 150000;
constexpr int      ALARM_PAIR    = 5;
constexpr int      ALARM_SOURCE  = 32 + ALARM_PAIR;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
ProgramConfig short_program(const Options &o, uint32_t ops) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : ops;
  return p;
}

SubordinateConfig system_config(const Options &o) {
  SubordinateConfig s;
  s.seed         = o.seed;
  s.ready_chance = 1.0 - o.backpressure;
  s.valid_chance = 1.0 - o.backpressure / 2;
  return s;
}

Expected ideal_run(const ProgramConfig &program, Failures &failures) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  DirectRig rig(r);
  std::string error = rig.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  return rig.expected();
}

void power_up(Harness &h, const std::function<void()> &configure) {
  h.set_core_reset(true);
  h.set_ref_reset(true);
  h.run(140);
  h.set_ref_reset(false);
  h.run(10);
  h.set_core_reset(false);
  h.regs().reset();
  h.release().reset();
  h.clear_checkpoint();
  if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
  h.run(100);
  if (configure) configure();
}

std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", (unsigned long long)value);
  return text;
}

uint32_t read_reg(Harness &h, uint32_t addr) { return h.apb_read(addr, false).data; }

bool wait_running(Harness &h) {
  bool ok = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                        "start-up with the fence open");
  if (ok && h.measured_skew() != h.options.skew)
    h.fail("core 1 left reset " + std::to_string(h.measured_skew()) + " cycles after core 0, the skew is " +
           std::to_string(h.options.skew));
  return ok;
}

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

// Lockstep run of a short program. The body runs once both program models
// have finished, or in mid-program when early is set, and the run is then
// closed and checked against the ideal run.
void collide_run(const Options &o, int argc, char **argv, Failures &failures, const ProgramConfig &program,
                 const SubordinateConfig &system, const std::function<void(Harness &)> &configure,
                 const std::function<void(Harness &)> &body, bool early = false) {
  Expected expected = ideal_run(program, failures);
  Harness h(o, program, system, argc, argv);
  power_up(h, [&] {
    if (configure) configure(h);
  });
  if (wait_running(h)) {
    if (!early)
      h.run_until([&] { return h.core(0).finished() && h.core(1).finished(); }, 40 * expected.cycles + 200000,
                  "the end of the program");
    if (!h.failed()) body(h);
    h.set_tcm_driver({});
    h.set_observer({});
    if (!h.failstop() && !h.failed()) {
      h.finish(expected, true);
      if (!h.pins_toggling(64)) h.fail("fail-safe pins not toggling at the end of the run");
    }
  }
  h.set_tcm_driver({});
  h.set_observer({});
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Directed TCM traffic
// ----------------------------------------------------------------------------
struct TcmOp {
  bool     write = false;
  uint16_t addr  = 0;
  uint64_t data  = 0;
  uint8_t  strb  = 0xff;
  int      gap   = 0;
  // Waits until every lane has reached its own sync op
  bool     sync  = false;
};

uint64_t strobe_mask(uint8_t strb) {
  uint64_t mask = 0;
  for (int b = 0; b < 8; ++b)
    if (strb >> b & 1) mask |= 0xffull << (8 * b);
  return mask;
}

// One core's request queue. A request is presented until its ready and a new
// one starts only while the core runs, so core 1 repeats core 0's requests S
// cycles later. Every read is checked against an image of the accepted writes.
struct TcmLane {
  std::deque<TcmOp> queue;
  std::map<uint16_t, uint64_t> image;
  bool     active     = false;
  bool     presenting = false;
  bool     read_wait        = false;
  bool     read_known       = false;
  uint16_t read_addr        = 0;
  uint64_t read_want        = 0;
  uint64_t seen             = ~0ull;
  uint64_t start            = 0;
  uint64_t accepted         = 0;
  uint64_t refused          = 0;
  uint64_t refused_run      = 0;
  uint64_t reads            = 0;
  uint64_t checked          = 0;
  uint64_t errors           = 0;
  // Same-word access accepted the cycle after a write
  uint64_t next_cycle       = 0;
  // Same-word access presented the cycle after a write
  uint64_t next_presented   = 0;
  uint64_t last_write_cycle = ~0ull;
  uint16_t last_write_addr  = 0;
  // Expected data of core 0's reads, taken by core 1's reads in lock mode
  std::deque<std::pair<bool, uint64_t>> expected;
  bool     request          = false;
  bool     ready            = false;
  uint16_t req_addr         = 0;
  // Refusal in the last sample that follows a write of the lane's own
  // within two cycles, its second slot, or a halt, quiesce or self-test
  bool     explained        = false;
  uint64_t unexplained      = 0;
  uint64_t stall_seen       = 0;

  bool idle() const { return queue.empty() && !presenting && !read_wait; }
};

class TcmDriver {
 public:
  TcmDriver(Harness &h, int lanes) : h_(h), lanes_(lanes) {}

  TcmLane &lane(int c) { return lane_[c]; }

  // The scrubber's write-back can hold a write for one cycle, and its
  // address is not visible here, so single refused cycles are allowed while
  // CTRL.SCRUB_EN is set, as it is after reset.
  bool scrubbing = true;

  // Starts both lanes on the same queue, core 1 S cycles after core 0 in lock mode.
  void start(const std::deque<TcmOp> &ops, uint64_t lag) {
    for (int c = 0; c < lanes_; ++c) {
      lane_[c].queue  = ops;
      lane_[c].active = true;
      lane_[c].start  = h_.now() + (c ? lag : 0);
    }
    h_.set_tcm_driver([this](int core, CoreOut &out) { drive(core, out); });
  }

  void start_lane(int c, const std::deque<TcmOp> &ops) {
    lane_[c].queue  = ops;
    lane_[c].active = true;
    lane_[c].start  = h_.now();
    h_.set_tcm_driver([this](int core, CoreOut &out) { drive(core, out); });
  }

  bool idle() const {
    for (int c = 0; c < lanes_; ++c)
      if (!lane_[c].idle()) return false;
    return true;
  }

  bool run(uint64_t limit, const std::string &what) {
    return h_.run_until([&] { return idle() || h_.failstop(); }, limit, what);
  }

  // Both lanes see one image in lock mode
  void shared_image(bool shared) { shared_ = shared; }
  // Called once a cycle after both lanes have taken the previous sample
  void on_cycle(const std::function<void()> &call) { on_cycle_ = call; }

 private:
  void observe(int c) {
    TcmLane &l              = lane_[c];
    const RecoveryProbe &p  = h_.probe();
    if (p.cycle == l.seen) return;
    l.seen                  = p.cycle;
    const CoreIn  &in       = p.core_in[c];
    const CoreOut &out      = p.core_out[c];
    std::map<uint16_t, uint64_t> &image = l.image;

    l.request    = l.presenting && out.tcm_req;
    l.ready      = in.tcm_ready;
    bool stalled = h_.observed_stall() != l.stall_seen;
    l.stall_seen = h_.observed_stall();
    if (l.read_wait) {
      l.read_wait = false;
      if (in.tcm_err) {
        l.errors++;
        h_.fail("core " + std::to_string(c) + " TCM read of word " + std::to_string(l.read_addr) +
                " flagged uncorrectable");
      } else if (l.read_known) {
        l.checked++;
        if (in.tcm_rdata != l.read_want)
          h_.fail("core " + std::to_string(c) + " TCM read of word " + std::to_string(l.read_addr) + " returned " +
                  hex64(in.tcm_rdata) + ", expected " + hex64(l.read_want));
      }
    }
    if (!l.presenting || !out.tcm_req) return;
    const TcmOp &op = l.queue.front();
    l.req_addr      = op.addr;
    if (!in.tcm_ready) {
      l.refused++;
      // A lock-mode write reaches its bank S cycles after it is taken and
      // uses it again two cycles later (specification 5.6).
      uint64_t slots = 2 + uint64_t(h_.split() ? 0 : h_.options.skew);
      l.explained = stalled || in.halt_req || !h_.fence_open() ||
                    (l.last_write_cycle != ~0ull && p.cycle - l.last_write_cycle <= slots) ||
                    (scrubbing && l.refused_run == 0);
      l.refused_run++;
      // Only core 0's stall is observed, so core 1's refusals are not judged.
      if (c == 0 && !l.explained && l.unexplained++ < 4)
        h_.fail("core " + std::to_string(c) + " TCM request to word " + std::to_string(op.addr) +
                " refused with no write of its own in its bank slots before, no halt and no self-test");
      return;
    }
    l.refused_run = 0;
    if (l.last_write_cycle + 1 == p.cycle && l.last_write_addr == op.addr && (!op.write || op.strb != 0xff))
      l.next_cycle++;
    l.accepted++;
    if (op.write) {
      uint64_t mask = strobe_mask(op.strb);
      auto it       = image.find(op.addr);
      bool known    = it != image.end();
      if (known || op.strb == 0xff) image[op.addr] = ((known ? it->second : 0) & ~mask) | (op.data & mask);
      else image.erase(op.addr);
      l.last_write_cycle = p.cycle;
      l.last_write_addr  = op.addr;
    } else {
      l.reads++;
      l.read_wait = true;
      l.read_addr = op.addr;
      // In lock mode core 1 takes core 0's expected data, because the shared
      // image already holds core 0's later writes.
      if (shared_ && c == 1) {
        std::deque<std::pair<bool, uint64_t>> &from = lane_[0].expected;
        l.read_known = !from.empty() && from.front().first;
        l.read_want  = from.empty() ? 0 : from.front().second;
        if (!from.empty()) from.pop_front();
      } else {
        auto it      = image.find(op.addr);
        l.read_known = it != image.end();
        l.read_want  = l.read_known ? it->second : 0;
        if (shared_ && lanes_ > 1) l.expected.push_back({l.read_known, l.read_want});
      }
    }
    l.presenting = false;
    l.queue.pop_front();
  }

  void drive(int c, CoreOut &out) {
    if (c >= lanes_) return;
    TcmLane &l = lane_[c];
    if (!l.active || h_.now() < l.start) return;
    if (c == 0) {
      for (int k = 0; k < lanes_; ++k)
        if (lane_[k].active) observe(k);
      if (on_cycle_) on_cycle_();
      release_sync();
    } else {
      observe(c);
    }
    const RecoveryProbe &p = h_.probe();
    const CoreIn &in       = p.core_in[c];
    if (!l.presenting && !l.queue.empty() && in.rst_n && !in.halt_req && !p.core_out[c].halted) {
      TcmOp &next = l.queue.front();
      if (next.sync) {
      } else if (next.gap > 0) next.gap--;
      else l.presenting = true;
    }
    out.tcm_req   = l.presenting;
    out.tcm_we    = l.presenting && l.queue.front().write;
    out.tcm_addr  = l.presenting ? l.queue.front().addr : 0;
    out.tcm_wdata = l.presenting && out.tcm_we ? l.queue.front().data : 0;
    out.tcm_wstrb = l.presenting && out.tcm_we ? l.queue.front().strb : 0;
    if (l.presenting && l.last_write_cycle + 1 == h_.now() && l.last_write_addr == out.tcm_addr)
      l.next_presented++;
  }

  void release_sync() {
    for (int k = 0; k < lanes_; ++k) {
      const TcmLane &l = lane_[k];
      if (!l.active || l.presenting || l.read_wait || l.queue.empty() || !l.queue.front().sync) return;
    }
    for (int k = 0; k < lanes_; ++k) lane_[k].queue.front().sync = false;
  }

  Harness &h_;
  int lanes_;
  std::function<void()> on_cycle_;
  bool shared_ = true;
  std::array<TcmLane, 2> lane_;
};

TcmOp write_op(uint16_t addr, uint64_t data, uint8_t strb = 0xff, int gap = 0) {
  TcmOp op;
  op.write = true;
  op.addr  = addr;
  op.data  = data;
  op.strb  = strb;
  op.gap   = gap;
  return op;
}

TcmOp read_op(uint16_t addr, int gap = 0) {
  TcmOp op;
  op.addr = addr;
  op.gap  = gap;
  return op;
}

uint64_t pattern(std::mt19937_64 &random, uint16_t addr) { return (random() & ~0xffffull) | addr; }

// ----------------------------------------------------------------------------
// TCM write then read or partial write of the same word in the next cycle
// ----------------------------------------------------------------------------
// Each pattern is issued back to back on words spread over the address bits,
// then a random mix on four words keeps one word busy in most cycles. Core 0
// may see ready low only within two cycles of a write of its own (the
// write's second slot) or while it is held by a close or a self-test.
void test_tcm_next_cycle(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = short_program(o, 2000);
  p.cold_words    = LARGE_FOOTPRINT;
  collide_run(o, argc, argv, failures, p, system_config(o), {}, [&](Harness &h) {
    std::mt19937_64 random(o.seed);
    std::deque<TcmOp> ops;
    std::vector<uint16_t> words;
    for (int bit = 0; bit < 14; ++bit) words.push_back(uint16_t(0x1555 ^ (1u << bit)));
    words.push_back(0x0000);
    words.push_back(0x3fff);
    for (uint16_t w : words) {
      // Full write, read
      ops.push_back(write_op(w, pattern(random, w), 0xff, 2));
      ops.push_back(read_op(w));
      // Full write, partial write, read
      ops.push_back(write_op(w, pattern(random, w), 0xff, 2));
      ops.push_back(write_op(w, random(), 0x0f));
      ops.push_back(read_op(w));
      // Partial write, partial write, read
      ops.push_back(write_op(w, random(), 0xf0, 2));
      ops.push_back(write_op(w, random(), 0x3c));
      ops.push_back(read_op(w));
      // Single-byte writes on every lane, each read back at once
      for (int b = 0; b < 8; ++b) {
        ops.push_back(write_op(w, random(), uint8_t(1u << b)));
        ops.push_back(read_op(w));
      }
      // Write, read, write, read
      for (int k = 0; k < 4; ++k) {
        ops.push_back(write_op(w, pattern(random, w), k & 1 ? 0xff : 0x81));
        ops.push_back(read_op(w));
      }
    }
    uint16_t busy[4] = {0x0123, 0x0124, 0x2123, 0x3ffe};
    for (uint16_t w : busy) ops.push_back(write_op(w, pattern(random, w)));
    for (int k = 0; k < 2000; ++k) {
      uint16_t w = busy[random() % 4];
      if (random() % 2) ops.push_back(read_op(w));
      else ops.push_back(write_op(w, random(), uint8_t(random() % 255 + 1)));
    }

    TcmDriver driver(h, 2);
    driver.start(ops, uint64_t(o.skew));
    driver.run(FAR_LIMIT, "the directed TCM accesses");
    const TcmLane &l = driver.lane(0);
    std::printf("skew %d: %llu accesses, %llu refused cycles, %llu reads checked, "
                "%llu same-word accesses presented and %llu accepted the cycle after a write\n",
                o.skew, (unsigned long long)l.accepted, (unsigned long long)l.refused,
                (unsigned long long)l.checked, (unsigned long long)l.next_presented,
                (unsigned long long)l.next_cycle);
    if (driver.lane(1).checked != l.checked) h.fail("core 1 checked a different number of reads than core 0");
    if (l.next_presented == 0) h.fail("no access to a word was presented the cycle after a write to it");
    if (l.checked < 1000) h.fail("fewer than 1,000 reads were checked");
    h.set_tcm_driver({});
  });
}

// ----------------------------------------------------------------------------
// Scrub against core writes
// ----------------------------------------------------------------------------
// The specification gives neither the scrub order nor its rate, so every
// word is written downwards with idle cycles between the writes, and an
// eighth of them upwards with partial strobes, so that the scrubber crosses
// the write front. A scrub write-back that a core write did not cancel
// leaves the old data behind.
void test_scrub_write(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = short_program(o, 500);
  p.cold_words    = LARGE_FOOTPRINT;
  collide_run(o, argc, argv, failures, p, system_config(o), {}, [&](Harness &h) {
    if (!(read_reg(h, reg::CTRL) & reg::CTRL_SCRUB_EN)) h.fail("CTRL.SCRUB_EN clear after reset");
    std::mt19937_64 random(o.seed * 7 + 1);
    TcmDriver driver(h, 2);
    for (int sweep = 0; sweep < 2 && !h.failed(); ++sweep) {
      std::deque<TcmOp> ops;
      int words = sweep == 0 ? TCM_WORDS_ALL : TCM_WORDS_ALL / 8;
      for (int k = 0; k < words; ++k) {
        uint16_t w  = uint16_t(sweep == 0 ? TCM_WORDS_ALL - 1 - k : k);
        int gap     = int(random() % 2);
        uint8_t strb = sweep == 0 ? 0xff : uint8_t(random() % 255 + 1);
        ops.push_back(write_op(w, pattern(random, w), strb, gap));
      }
      driver.start(ops, uint64_t(o.skew));
      driver.run(FAR_LIMIT, "write sweep " + std::to_string(sweep));
    }
    std::deque<TcmOp> reads;
    for (int k = 0; k < TCM_WORDS_ALL; ++k) reads.push_back(read_op(uint16_t(k)));
    driver.start(reads, uint64_t(o.skew));
    driver.run(FAR_LIMIT, "the read-back");
    const TcmLane &l = driver.lane(0);
    std::printf("%llu accesses, %llu refused cycles, %llu words read back\n", (unsigned long long)l.accepted,
                (unsigned long long)l.refused, (unsigned long long)l.checked);
    if (l.checked != uint64_t(TCM_WORDS_ALL)) h.fail("not every TCM word was read back with known data");
    uint64_t status = h.fault_status();
    if (status) h.fail("fault status " + hex64(status) + " after the scrub sweeps");
    h.set_tcm_driver({});
  });
}

// ----------------------------------------------------------------------------
// Registers written or read while the hardware updates them
// ----------------------------------------------------------------------------
// Counters are read back to back while the epoch timer closes small epochs.
// Each value must lie between the commits seen before and after the read,
// and no counter may step back or run faster than the clock.
void check_counters(Harness &h) {
  // The new timer value may wait for the next epoch, so one close is forced.
  h.apb_write(reg::EPOCH_TIMER, 400);
  uint64_t commits = h.commits();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
  h.run_until([&] { return h.commits() > commits; }, 20000, "the software commit");
  uint64_t last_cycle     = h.now();
  uint32_t last_stall     = read_reg(h, reg::STALL_CYCLES);
  uint32_t last_selftest  = read_reg(h, reg::SELFTEST_COUNT);
  uint32_t last_timer     = read_reg(h, reg::CLOSE_COUNT);
  uint64_t on_commit  = 0;
  for (int k = 0; k < 3000 && !h.failed(); ++k) {
    uint32_t addr   = k % 4 == 0 ? reg::STALL_CYCLES : k % 4 == 1 ? reg::SELFTEST_COUNT
                    : k % 4 == 2 ? reg::CLOSE_COUNT : reg::EPOCH_COUNT;
    uint64_t before = h.commits();
    uint64_t start  = h.now();
    uint32_t value  = read_reg(h, addr);
    uint64_t after  = h.commits();
    if (after != before) on_commit++;
    if (addr == reg::EPOCH_COUNT && (value < before || value > after))
      h.fail("EPOCH_COUNT read " + std::to_string(value) + " while the commits went from " + std::to_string(before) +
             " to " + std::to_string(after));
    if (addr == reg::STALL_CYCLES) {
      if (value < last_stall || value - last_stall > h.now() - last_cycle)
        h.fail("STALL_CYCLES went from " + std::to_string(last_stall) + " to " + std::to_string(value) + " in " +
               std::to_string(h.now() - last_cycle) + " cycles");
      last_stall = value;
      last_cycle = start;
    }
    if (addr == reg::SELFTEST_COUNT) {
      if (value < last_selftest) h.fail("SELFTEST_COUNT stepped back");
      last_selftest = value;
    }
    if (addr == reg::CLOSE_COUNT) {
      if (value < last_timer || value > after) h.fail("CLOSE_COUNT 0 read " + std::to_string(value) +
                                                      " after " + std::to_string(after) + " commits");
      last_timer = value;
    }
  }
  std::printf("%llu commits, %llu counter reads spanned a commit\n", (unsigned long long)h.commits(),
              (unsigned long long)on_commit);
  if (on_commit == 0) h.fail("no counter read spanned a commit");
  h.apb_write(reg::EPOCH_TIMER, 20000);
}

// An external alarm that ends in the status register within a few cycles of
// a W1C of its bit. Over a sweep of the offset, one alarm must land in the
// cycle of the clear. A fault is lost when its bit is clear afterwards and
// o_irq never rose for it.
void check_status_clear(Harness &h) {
  std::string outcomes;
  int lost = 0, before_clear = 0, kept = 0;
  for (int offset = -4; offset <= 20 && !h.failed(); ++offset) {
    h.apb_write(reg::FCU_STATUS_LO, 0xffffffff);
    h.apb_write(reg::FCU_STATUS_HI, 0xffffffff);
    h.run(10);
    if (h.fault_status() || h.irq()) {
      h.fail("status or o_irq still set before offset " + std::to_string(offset));
      break;
    }
    // The alarm pair is equal for two cycles from the onset, and the write's
    // setup cycle is the write cycle, its access cycle the one after.
    uint64_t write = h.now() + 8;
    int64_t  onset = int64_t(write) + offset;
    bool irq_seen  = false;
    auto apply     = [&h, onset](uint64_t cycle) {
      int64_t age = int64_t(cycle) - onset;
      h.ext_alarm(ALARM_PAIR, age >= 0 && age < 2 ? 0 : 1, 0);
    };
    apply(h.now());
    h.set_observer([&h, &irq_seen, apply] {
      apply(h.now());
      if (h.irq()) irq_seen = true;
    });
    h.run(write - h.now());
    h.apb_write(reg::FCU_STATUS_HI, 1u << (ALARM_SOURCE - 32), 0xf, false);
    h.run(40);
    h.set_observer({});
    h.ext_alarm(ALARM_PAIR, 1, 0);
    bool set = h.fault_status() >> ALARM_SOURCE & 1;
    if (h.irq() != set) h.fail("o_irq " + std::to_string(h.irq()) + " with the EXT bit " + std::to_string(set));
    char mark = set ? 'S' : irq_seen ? 'c' : 'L';
    outcomes.push_back(mark);
    if (mark == 'L') lost++;
    if (mark == 'c') before_clear++;
    if (mark == 'S') kept++;
  }
  std::printf("status clear sweep from offset -4 (S kept, c raised then cleared, L lost): %s\n", outcomes.c_str());
  if (lost) h.fail(std::to_string(lost) + " external alarms were lost to a W1C of their status bit");
  if (!before_clear || !kept) h.fail("the sweep did not cross the cycle of the clear");
  h.apb_write(reg::FCU_STATUS_LO, 0xffffffff);
  h.apb_write(reg::FCU_STATUS_HI, 0xffffffff);
  h.run(10);
}

void test_apb_update(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = short_program(o, 2000);
  collide_run(o, argc, argv, failures, p, system_config(o), {}, [&](Harness &h) {
    check_counters(h);
    if (!h.failed()) check_status_clear(h);
  });
}

// ----------------------------------------------------------------------------
// Software close in the cycle of a timer close
// ----------------------------------------------------------------------------
// The cores are idle, so the timer closes at a fixed distance after each
// commit. The distance and the latency of a software close are measured
// first, then CLOSE_REQ is written so that both closes start within a few
// cycles of each other.
struct CloseWatch {
  uint64_t last_commit = 0;
  uint64_t halt_rise   = 0;
  bool     halt        = false;
};

void watch_closes(Harness &h, CloseWatch &watch) {
  h.set_observer([&h, &watch] {
    const RecoveryProbe &p = h.probe();
    bool halt              = p.core_in[0].halt_req;
    if (halt && !watch.halt) watch.halt_rise = p.cycle;
    watch.halt = halt;
  });
}

uint64_t next_commit(Harness &h, const std::string &what) {
  uint64_t before = h.commits();
  h.run_until([&] { return h.commits() > before; }, 40000, what);
  return h.now();
}

void test_close_collide(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = short_program(o, 1000);
  collide_run(o, argc, argv, failures, p, system_config(o), {}, [&](Harness &h) {
    constexpr uint32_t TIMER = 800;
    CloseWatch watch;
    watch_closes(h, watch);
    h.apb_write(reg::EPOCH_TIMER, TIMER);

    // Timer distance, twice to see that it is fixed
    next_commit(h, "a timer commit");
    std::array<int64_t, 2> distance{};
    for (int k = 0; k < 2; ++k) {
      uint64_t commit = next_commit(h, "the next commit");
      watch.halt_rise = 0;
      next_commit(h, "the timer commit");
      distance[k] = int64_t(watch.halt_rise) - int64_t(commit);
    }
    // Software latency: a request well inside the epoch
    next_commit(h, "a commit before the software close");
    h.run(200);
    uint32_t timer0 = read_reg(h, reg::CLOSE_COUNT);
    uint32_t sw0    = read_reg(h, reg::CLOSE_COUNT + 12);
    watch.halt_rise = 0;
    uint64_t write  = h.now();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    h.run_until([&] { return watch.halt_rise != 0; }, 2000, "the software close");
    int64_t latency = int64_t(watch.halt_rise) - int64_t(write);
    next_commit(h, "the software commit");
    if (read_reg(h, reg::CLOSE_COUNT + 12) != sw0 + 1 || read_reg(h, reg::CLOSE_COUNT) != timer0)
      h.fail("a software close alone was not counted as exactly one software close");
    std::printf("timer close starts %lld and %lld cycles after a commit, a software close %lld cycles after "
                "the write\n", (long long)distance[0], (long long)distance[1], (long long)latency);
    if (distance[0] != distance[1] || distance[0] <= 0 || latency <= 0) {
      h.fail("the close timing is not fixed with idle cores, the sweep cannot be aimed");
      return;
    }

    // Sweep of the offset between the two closes
    std::string outcomes;
    uint64_t extra = 0, both = 0;
    for (int offset = -6; offset <= 6 && !h.failed(); ++offset) {
      uint64_t base   = next_commit(h, "a commit before the sweep point");
      uint32_t timer1 = read_reg(h, reg::CLOSE_COUNT);
      uint32_t sw1    = read_reg(h, reg::CLOSE_COUNT + 12);
      uint64_t aim    = base + uint64_t(distance[0] + offset - latency);
      if (aim <= h.now()) {
        h.fail("sweep point " + std::to_string(offset) + " is already past");
        break;
      }
      h.run(aim - h.now());
      uint64_t commits = h.commits();
      h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
      h.run_until([&] { return h.commits() > commits; }, 20000, "the commit of sweep point " + std::to_string(offset));
      // A second close, if the request was kept, starts within its latency of the resume.
      h.run(uint64_t(latency) + 400);
      uint64_t closes = h.commits() - commits;
      uint32_t timer2 = read_reg(h, reg::CLOSE_COUNT);
      uint32_t sw2    = read_reg(h, reg::CLOSE_COUNT + 12);
      uint32_t counted = (timer2 - timer1) + (sw2 - sw1);
      if (counted < closes)
        h.fail("sweep point " + std::to_string(offset) + ": " + std::to_string(closes) + " commits but " +
               std::to_string(counted) + " closes counted");
      if (closes > 1) extra++;
      if (timer2 != timer1 && sw2 != sw1 && closes == 1) both++;
      char text[48];
      std::snprintf(text, sizeof text, " %+d:%llut%us%u", offset, (unsigned long long)closes, timer2 - timer1,
                    sw2 - sw1);
      outcomes += text;
    }
    std::printf("offset:commits, timer and software counts%s\n", outcomes.c_str());
    std::printf("%llu points gave a second close, %llu counted one close under both causes\n",
                (unsigned long long)extra, (unsigned long long)both);
    uint32_t epochs = read_reg(h, reg::EPOCH_COUNT);
    if (epochs != h.commits()) h.fail("EPOCH_COUNT differs from the observed commits");
    h.apb_write(reg::EPOCH_TIMER, 20000);
    h.set_observer({});
  });
}

// ----------------------------------------------------------------------------
// Core read overlapping a released, unacknowledged write
// ----------------------------------------------------------------------------
// Small epochs and slow write responses keep released bursts in flight on
// system port 0 while the program loads from the same 512 bytes. Every load
// must return the ideal run's data.
struct Span {
  uint64_t first, last;
};

Span burst_span(const AxiAx &ax) {
  uint64_t bytes = uint64_t(ax.len + 1) << ax.size;
  if (ax.burst == BURST_WRAP) {
    uint64_t base = ax.addr & ~(bytes - 1);
    return {base, base + bytes - 1};
  }
  if (ax.burst == BURST_FIXED) return {ax.addr, ax.addr + (1ull << ax.size) - 1};
  return {ax.addr, ax.addr + bytes - 1};
}

struct InFlight {
  Span     span;
  uint8_t  id;
  uint64_t index;
};

struct ReleaseWatch {
  std::deque<InFlight> writes;
  uint64_t aw_count    = 0;
  uint64_t wlast_count = 0;
  uint64_t overlapped  = 0;
  uint64_t stale       = 0;
};

void watch_release(Harness &h, ReleaseWatch &watch) {
  h.set_observer([&h, &watch] {
    const AxiReq &req = h.system_request(0);
    const AxiRsp &rsp = h.system_response(0);
    if (req.aw_valid && rsp.aw_ready) watch.writes.push_back({burst_span(req.aw), req.aw.id, watch.aw_count++});
    if (req.w_valid && rsp.w_ready && req.w.last) watch.wlast_count++;
    if (rsp.b_valid && req.b_ready)
      for (auto it = watch.writes.begin(); it != watch.writes.end(); ++it)
        if (it->id == rsp.b_id) {
          watch.writes.erase(it);
          break;
        }
    const RecoveryProbe &p = h.probe();
    if (p.core_out[0].ar_valid && p.core_in[0].ar_ready) {
      Span read = burst_span(p.core_out[0].ar);
      for (const auto &w : watch.writes)
        if (w.span.first <= read.last && read.first <= w.span.last) {
          watch.overlapped++;
          if (w.index >= watch.wlast_count) watch.stale++;
          break;
        }
    }
  });
}

void test_read_released(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = short_program(o, 1500);
  p.tcm_16ths     = 2;
  p.device_pm     = 0;
  p.load_pm       = 350;
  p.store_pm      = 250;
  p.load_span     = 0x200;
  p.store_span    = 0x200;
  p.bstore_pm     = 40;
  p.bload_pm      = 40;
  SubordinateConfig s = system_config(o);
  s.write_latency     = 120;
  s.ready_chance      = 0.5;
  ReleaseWatch watch;
  collide_run(o, argc, argv, failures, p, s, [](Harness &h) { h.apb_write(reg::EPOCH_TIMER, 600); },
              [&](Harness &h) {
                watch_release(h, watch);
                h.run_until([&] { return h.core(0).finished() && h.core(1).finished(); }, FAR_LIMIT,
                            "the end of the program");
                h.set_observer({});
                std::printf("%llu released bursts, %llu core reads overlapped one in flight, %llu before its "
                            "last beat was sent\n", (unsigned long long)watch.aw_count,
                            (unsigned long long)watch.overlapped, (unsigned long long)watch.stale);
                if (watch.stale == 0) h.fail("no core read overlapped a released write before its last beat was sent");
              }, true);
}

// ----------------------------------------------------------------------------
// Two TCM accesses to one bank in one cycle
// ----------------------------------------------------------------------------
// The specification names the rule but gives no bank map, so in split mode
// both cores present a pair in the same cycle with addresses that differ in
// one bit, in every order of read and write, and then with core 1 one cycle
// behind a write of core 0. Whenever both request, one must be served unless
// core 0 is in the second slot of a write of its own, and every read must
// return its own half's data.
bool enter_split(Harness &h) {
  h.expect_split_entry();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  if (!h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) return false;
  h.set_split(true);
  return true;
}

bool enter_lock(Harness &h) {
  uint32_t ctrl = h.regs().value(reg::CTRL) & ~(reg::CTRL_SPLIT_REQ | reg::CTRL_LOCK_SRC);
  h.set_capture_core(0);
  h.apb_write(reg::CTRL, ctrl);
  if (!h.run_until([&] { return h.core(1).in_reset(); }, 20000, "the lock-entry reset")) return false;
  h.set_split(false);
  return h.run_until([&] {
    return !h.core(0).in_reset() && !h.core(0).halted() && h.fence_open() &&
           !(read_reg(h, reg::STATUS) & reg::STATUS_MODE);
  }, 20000, "lock mode with the fence open");
}

struct BankStats {
  uint64_t both         = 0;
  uint64_t one_refused  = 0;
  uint64_t both_refused = 0;
  uint64_t unexplained  = 0;
  std::array<uint64_t, 15> conflicts{};
  std::array<uint64_t, 15> pairs{};
};

void test_tcm_bank(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = short_program(o, 1000);
  p.cold_words    = LARGE_FOOTPRINT;
  collide_run(o, argc, argv, failures, p, system_config(o), {}, [&](Harness &h) {
    if (!enter_split(h)) return;
    h.run(200);
    std::mt19937_64 random(o.seed * 5 + 3);
    constexpr uint16_t BASE       = 0x0a5a;
    // A half holds 8,192 words, and the specification does not say what a
    // split-mode address with bit 13 set reaches.
    constexpr int      SPLIT_BITS = 13;
    std::array<std::deque<TcmOp>, 2> ops;
    std::vector<int> bit_of_pair;

    // Every word used is written in full on its own first
    for (int bit = -1; bit < SPLIT_BITS; ++bit) {
      uint16_t w = bit < 0 ? BASE : uint16_t(BASE ^ (1u << bit));
      for (int c = 0; c < 2; ++c) ops[c].push_back(write_op(w, pattern(random, w) ^ uint64_t(c) << 40, 0xff, 1));
    }
    // Same cycle, core 1 on the address with one bit changed (bit 14 means the same address)
    for (int round = 0; round < 4; ++round)
      for (int bit = 0; bit <= SPLIT_BITS; ++bit) {
        uint16_t a = BASE, b = bit == SPLIT_BITS ? BASE : uint16_t(BASE ^ (1u << bit));
        bool write0 = round & 1, write1 = round & 2;
        TcmOp first  = write0 ? write_op(a, pattern(random, a)) : read_op(a);
        TcmOp second = write1 ? write_op(b, pattern(random, b), uint8_t(random() % 255 + 1)) : read_op(b);
        first.sync = second.sync = true;
        ops[0].push_back(first);
        ops[1].push_back(second);
        bit_of_pair.push_back(bit);
        // Core 1 one cycle behind a write of core 0, in its second slot
        TcmOp late  = write_op(a, pattern(random, a));
        TcmOp after = round & 1 ? write_op(b, pattern(random, b)) : read_op(b);
        late.sync = after.sync = true;
        after.gap = 1;
        ops[0].push_back(late);
        ops[1].push_back(after);
      }
    for (int c = 0; c < 2; ++c)
      for (int bit = -1; bit < SPLIT_BITS; ++bit)
        ops[c].push_back(read_op(bit < 0 ? BASE : uint16_t(BASE ^ (1u << bit)), 1));

    TcmDriver driver(h, 2);
    driver.shared_image(false);
    BankStats stats;
    driver.on_cycle([&] {
      const TcmLane &l0 = driver.lane(0);
      const TcmLane &l1 = driver.lane(1);
      if (!l0.request || !l1.request) return;
      stats.both++;
      uint16_t diff = uint16_t(l0.req_addr ^ l1.req_addr);
      int bit       = diff == 0 ? SPLIT_BITS : __builtin_popcount(diff) == 1 ? __builtin_ctz(diff) : -1;
      if (bit >= 0) {
        stats.pairs[size_t(bit)]++;
        if (l0.ready != l1.ready) stats.conflicts[size_t(bit)]++;
      }
      if (!l0.ready && !l1.ready) {
        stats.both_refused++;
        if (!l0.explained && stats.unexplained++ < 4)
          h.fail("both cores' TCM requests refused in the same cycle, one without a write of its own before it");
      } else if (!l0.ready || !l1.ready) {
        stats.one_refused++;
      }
    });
    driver.start_lane(0, ops[0]);
    driver.start_lane(1, ops[1]);
    driver.run(FAR_LIMIT, "the paired TCM accesses");
    for (int c = 0; c < 2; ++c)
      std::printf("core %d: %llu accesses, %llu refused cycles, %llu reads checked\n", c,
                  (unsigned long long)driver.lane(c).accepted, (unsigned long long)driver.lane(c).refused,
                  (unsigned long long)driver.lane(c).checked);
    std::printf("%llu cycles with both requesting, %llu with one refused, %llu with both refused after their "
                "own writes\n", (unsigned long long)stats.both, (unsigned long long)stats.one_refused,
                (unsigned long long)stats.both_refused);
    std::string map;
 for (int bit = 0; bit <= SPLIT_BITS; ++bit) {
      char text[40];
      std::snprintf(text, sizeof text, " %s:%llu/%llu", bit == SPLIT_BITS ? "same" : std::to_string(bit).c_str(),
                    (unsigned long long)stats.conflicts[size_t(bit)], (unsigned long long)stats.pairs[size_t(bit)]);
      map += text;
    }
    std::printf("refused of paired cycles by the address bit that differs:%s\n", map.c_str());
    if (stats.both < 60) h.fail("fewer than 60 cycles with both cores requesting the TCM");
    if (driver.lane(0).checked + driver.lane(1).checked < 60) h.fail("fewer than 60 reads were checked");
    if (h.failstop()) h.fail("fail-stop in split mode");
    h.set_tcm_driver({});
    if (!h.failed()) enter_lock(h);
  });
}

// ----------------------------------------------------------------------------
// Requests made during a mode change and in split mode
// ----------------------------------------------------------------------------
// A software close requested while the exit to split mode is under way must
// be dropped, and a self-test requested in split mode must wait for the next
// lock entry.
void test_mode_requests(const Options &o, int argc, char **argv, Failures &failures) {
  ProgramConfig p = short_program(o, 1000);
  collide_run(o, argc, argv, failures, p, system_config(o), {}, [&](Harness &h) {
    uint32_t software  = read_reg(h, reg::CLOSE_COUNT + 12);
    uint32_t selftests = read_reg(h, reg::SELFTEST_COUNT);
    uint64_t commits   = h.commits();

    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    bool pending = !(read_reg(h, reg::STATUS) & reg::STATUS_MODE);
    if (!h.run_until([&] { return read_reg(h, reg::STATUS) & reg::STATUS_MODE; }, 20000, "split mode")) return;
    h.set_split(true);
    h.run(3000);
    uint64_t exit_commits = h.commits() - commits;
    uint32_t software_now = read_reg(h, reg::CLOSE_COUNT + 12);
    std::printf("exit to split mode: %llu commits, software closes %u\n", (unsigned long long)exit_commits,
                software_now - software);
    if (!pending) h.fail("the exit to split mode ended before the close request");
    if (software_now != software) h.fail("a software close requested during the exit to split mode was counted");
    if (exit_commits != 1) h.fail(std::to_string(exit_commits) + " commits for the exit to split mode, expected 1");

    // Self-test request in split mode
    uint32_t split_selftests = read_reg(h, reg::SELFTEST_COUNT);
    uint64_t request         = h.now();
    uint64_t window_start    = 0;
    h.set_observer([&h, &window_start] {
      if (h.in_selftest() && !window_start) window_start = h.now();
    });
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SELFTEST_REQ);
    h.run(200);
    h.set_observer({});
    if (window_start) h.fail("a self-test started " + std::to_string(window_start - request) +
                             " cycles after SELFTEST_REQ in split mode");
    h.run(2000);
    uint32_t before_entry = read_reg(h, reg::SELFTEST_COUNT);
    if (!enter_lock(h)) return;
    h.run(200);
    uint32_t after_entry = read_reg(h, reg::SELFTEST_COUNT);
    std::printf("self-tests: %u before the exit, %u in split mode, %u at the lock entry\n",
                split_selftests - selftests, before_entry - split_selftests, after_entry - before_entry);
    if (after_entry == before_entry) h.fail("no self-test ran at the lock entry");
  });
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct Registrar {
  Registrar() {
    auto &r              = test_registry();
    r["tcm_next_cycle"]  = test_tcm_next_cycle;
    r["scrub_write"]     = test_scrub_write;
    r["apb_update"]      = test_apb_update;
    r["close_collide"]   = test_close_collide;
    r["read_released"]   = test_read_released;
    r["tcm_bank"]        = test_tcm_bank;
    r["mode_requests"]   = test_mode_requests;
  }
} registrar;

}  // namespace
