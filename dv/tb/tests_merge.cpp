// ============================================================================
// tests_merge.cpp  Reads over held writes at the top level
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "merge_model.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint64_t CASE_BASE   = MEM_BASE + 0x10000;
constexpr uint64_t CASE_BYTES  = 128;
constexpr uint32_t IDLE_TIMER  = 1000000;
constexpr uint32_t IDLE_PERIOD = 0xffff;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// ----------------------------------------------------------------------------
// Bursts and strobes
// ----------------------------------------------------------------------------
enum class Strobes { FULL, NONE, SINGLE, ALTERNATE, RANDOM };
constexpr int STROBE_CLASSES = 4;

const char *strobe_name(Strobes s) {
  static const char *names[] = {"full", "none", "single", "alternate", "random"};
  return names[int(s)];
}

AxiAx burst(uint64_t addr, uint8_t len, uint8_t size = 3, uint8_t kind = BURST_INCR, uint8_t id = 0) {
  AxiAx ax;
  ax.addr  = addr;
  ax.len   = len;
  ax.size  = size;
  ax.burst = kind;
  ax.id    = id;
  return ax;
}

std::vector<AxiW> make_beats(const AxiAx &ax, Strobes s, Random &rng) {
  std::vector<AxiW> beats;
  for (int n = 0; n <= ax.len; ++n) {
    uint8_t lanes = beat_lanes(ax, n);
    AxiW    w;
    w.data = rng.next();
    switch (s) {
      case Strobes::FULL: w.strb = lanes; break;
      case Strobes::NONE: w.strb = 0; break;
      case Strobes::SINGLE: {
        int count = __builtin_popcount(lanes), pick = n % std::max(count, 1);
        for (int b = 0; b < 8; ++b)
          if (lanes >> b & 1 && pick-- == 0) w.strb = uint8_t(1u << b);
        break;
      }
      case Strobes::ALTERNATE: w.strb = uint8_t(lanes & (n % 2 ? 0xaa : 0x55)); break;
      default: w.strb = uint8_t(lanes & rng.next()); break;
    }
    w.last = n == ax.len;
    beats.push_back(w);
  }
  return beats;
}

// ----------------------------------------------------------------------------
// Script builder
// ----------------------------------------------------------------------------
struct ReadTag {
  std::string group;
  int anchor_write = -1;   // write whose last beat the distance counts from
  int distance     = -1;   // intended distance in cycles
};

struct Builder {
  std::shared_ptr<BusScript> script = std::make_shared<BusScript>();
  std::map<int, ReadTag> tags;

  int add(const ScriptItem &item) {
    script->items.push_back(item);
    return int(script->items.size()) - 1;
  }
  int write(const AxiAx &ax, const std::vector<AxiW> &beats, int after, Anchor anchor, uint32_t delay) {
    ScriptItem item;
    item.write  = true;
    item.ax     = ax;
    item.beats  = beats;
    item.after  = after;
    item.anchor = after < 0 ? Anchor::START : anchor;
    item.delay  = delay;
    return add(item);
  }
  int read(const AxiAx &ax, int after, Anchor anchor, uint32_t delay, const std::string &group) {
    ScriptItem item;
    item.ax     = ax;
    item.after  = after;
    item.anchor = after < 0 ? Anchor::START : anchor;
    item.delay  = delay;
    int index   = add(item);
    tags[index] = {group, -1, -1};
    return index;
  }
  // A read at a distance after the last W beat of a write, 0 meaning the same cycle
  int read_after(const AxiAx &ax, int write, int distance, const std::string &group) {
    ScriptItem item;
    item.ax             = ax;
    item.after          = write;
    item.anchor         = Anchor::LAST_W;
    item.delay          = uint32_t(distance);
    item.with_last_beat = distance == 0;
    int index           = add(item);
    tags[index]         = {group, write, distance};
    return index;
  }
};

// ----------------------------------------------------------------------------
// System port 0 watcher
// ----------------------------------------------------------------------------
struct SystemWatch {
  struct Read {
    AxiAx    ax;
    uint64_t cycle = 0;
    std::vector<SystemBeat> beats;
  };
  struct Write {
    uint8_t  id;
    uint64_t acked = NEVER;
  };
  std::vector<Read>  reads;
  std::vector<Write> writes;
  std::array<int, 8> window{-1, -1, -1, -1, -1, -1, -1, -1};
  std::vector<std::string> errors;

  void step(const Harness &h) {
    const AxiReq &req = h.system_request(0);
    const AxiRsp &rsp = h.system_response(0);
    uint64_t cycle    = h.now() - 1;
    if (req.aw_valid && rsp.aw_ready) writes.push_back({req.aw.id, NEVER});
    if (rsp.b_valid && req.b_ready) {
      auto it = std::find_if(writes.begin(), writes.end(),
                             [&](const Write &w) { return w.id == rsp.b_id && w.acked == NEVER; });
      if (it != writes.end()) it->acked = cycle;
    }
    if (req.ar_valid && rsp.ar_ready) {
      window[req.ar.id & 7] = int(reads.size());
      reads.push_back({req.ar, cycle, {}});
    }
    if (rsp.r_valid && req.r_ready) {
      int k = window[rsp.r_id & 7];
      if (k < 0) errors.push_back("system R on window " + std::to_string(rsp.r_id) + " with no read");
      else reads[size_t(k)].beats.push_back({rsp.r_data, rsp.r_resp});
    }
  }
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
struct ReadResult {
  int      item;
  ReadTag  tag;
  int64_t  distance = -100;    // measured AR cycle minus last W cycle
  uint64_t latency  = 0;       // AR to last R at core 0
  ReadVerdict verdict;
};

class Bench {
 public:
  Bench(const Options &o, Builder &builder, const SubordinateConfig &system, int argc, char **argv)
      : o_(o), builder_(builder), h(o, script_program(o, builder.script), system, argc, argv),
        model_(o.skew) {
    for (const auto &item : builder.script->items)
      if (item.write) write_items_.push_back(&item - builder.script->items.data());
    for (const auto &item : builder.script->items)
      if (item.write) model_.add_write(item.ax, item.beats);
  }

  void start(uint32_t epoch_timer = IDLE_TIMER, uint32_t selftest_period = IDLE_PERIOD) {
    power_up(h, [&] {
      if (epoch_timer) h.apb_write(reg::EPOCH_TIMER, epoch_timer);
      if (selftest_period) h.apb_write(reg::SELFTEST_PERIOD, selftest_period);
    });
    h.set_observer([this] { watch_.step(h); });
  }

  // Runs until both scripts are done, calling the hook before every cycle
  bool run(uint64_t limit, const std::function<void()> &hook = {}) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (engine(0).done() && engine(1).done()) return true;
      if (h.failstop()) break;
      if (hook) hook();
      h.cycle();
    }
    std::string pending;
    const auto &records = engine(0).records();
    for (size_t i = 0; i < records.size() && pending.empty(); ++i) {
      const ItemRecord &r = records[i];
      bool open = builder_.script->items[i].write ? r.response == NEVER : r.local_last == NEVER;
      if (open)
        pending = ", first open item " + std::to_string(i) + " " + to_string(builder_.script->items[i].ax) +
                  " address " + (r.address == NEVER ? std::string("none") : std::to_string(r.address));
    }
    h.fail("seed " + std::to_string(o_.seed) + ": the script did not finish within " + std::to_string(limit) +
           " cycles" + pending);
    return false;
  }

  const ScriptEngine &engine(int core) const { return *h.core(core).script_engine(); }

  void close_epoch() {
    uint64_t before = h.commits();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
    h.run_until([&] { return h.commits() > before; }, 20000, "the closing commit");
  }

  // Judges every read against the model, then drains and checks the images.
  std::vector<ReadResult> judge(uint64_t allowed_sources) {
    const auto &items = builder_.script->items;
    const auto &rec0  = engine(0).records();
    const auto &rec1  = engine(1).records();
    for (int c = 0; c < 2; ++c)
      for (const auto &e : engine(c).errors) h.fail("core " + std::to_string(c) + " script: " + e);
    for (const auto &e : watch_.errors) h.fail(e);

    // Write records into the model, in arrival order on both sides
    for (size_t k = 0; k < write_items_.size(); ++k) {
      const ItemRecord &r = rec0[size_t(write_items_[k])];
      model_.set_address(k, r.address);
      model_.set_last_w(k, r.last_w);
      if (k < watch_.writes.size()) model_.set_acked(k, watch_.writes[k].acked);
      if (r.b_resp != RESP_OKAY)
        h.fail("early B of " + to_string(items[size_t(write_items_[k])].ax) + " is " + std::to_string(r.b_resp));
    }

    std::vector<ReadResult> results;
    size_t   sys_index = 0;
    uint64_t prev_last = 0;
    for (size_t i = 0; i < items.size(); ++i) {
      if (items[i].write) continue;
      const ItemRecord &r = rec0[i];
      ReadResult res;
      res.item = int(i);
      auto tag = builder_.tags.find(int(i));
      if (tag != builder_.tags.end()) res.tag = tag->second;
      if (res.tag.anchor_write >= 0 && rec0[size_t(res.tag.anchor_write)].last_w != NEVER && r.address != NEVER)
        res.distance = int64_t(r.address) - int64_t(rec0[size_t(res.tag.anchor_write)].last_w);
      if (sys_index >= watch_.reads.size()) {
        h.fail("read " + to_string(items[i].ax) + " never reached the system port");
        continue;
      }
      const auto &sys = watch_.reads[sys_index++];
      if (sys.ax.addr != items[i].ax.addr || sys.ax.len != items[i].ax.len)
        h.fail("system read " + to_string(sys.ax) + " in the place of " + to_string(items[i].ax));
      if (!r.r.empty()) {
        res.latency = r.r.back().cycle - r.address;
        // R bursts leave whole and in address order
        if (r.r.front().cycle <= prev_last && prev_last)
          h.fail("read " + to_string(items[i].ax) + " starts at cycle " + std::to_string(r.r.front().cycle) +
                 " before the older read ends at " + std::to_string(prev_last));
        prev_last = r.r.back().cycle;
      }
      res.verdict = model_.check(items[i].ax, r.address, sys.beats, r.r);
      for (const auto &e : res.verdict.errors) h.fail("seed " + std::to_string(o_.seed) + ": " + e);

      // Core 1 sees the same beats
      const ItemRecord &r1 = rec1[i];
      bool same = r1.r.size() == r.r.size();
      for (size_t n = 0; same && n < r.r.size(); ++n)
        same = r1.r[n].data == r.r[n].data && r1.r[n].resp == r.r[n].resp;
      if (!same) h.fail("core 1 saw other R beats than core 0 for " + to_string(items[i].ax));
      results.push_back(res);
    }

    // Drain and images
    close_epoch();
    h.run_until(
        [&] {
          if (h.release().unreleased()) return false;
          for (const auto &w : watch_.writes)
            if (w.acked == NEVER) return false;
          return true;
        },
        20000, "the release drain");
    h.run(50);
    h.release().final_check();
    MemoryImage expected(o_.seed | 1);
    model_.apply(expected);
    auto diff = h.space().memory.differences(expected);
    if (!diff.empty())
      h.fail("system memory at " + hex(diff[0]) + " is " + hex(h.space().memory.read(diff[0])) + ", expected " +
             hex(expected.read(diff[0])));
    if (h.failstop()) h.fail("fail-stop");
    uint64_t status = h.fault_status();
    if (status & ~allowed_sources) h.fail("fault status " + hex(status));
    h.check_no_corruption();
    return results;
  }

  void adopt(Failures &failures) {
    for (const auto &f : h.failures()) failures.push_back(f);
  }

 private:
  const Options &o_;
  Builder &builder_;

 public:
  Harness h;

 private:
  MergeModel model_;
  SystemWatch watch_;
  std::vector<long> write_items_;
};

// ----------------------------------------------------------------------------
// Summaries
// ----------------------------------------------------------------------------
struct Totals {
  int reads = 0, definite = 0, either = 0, either_newest = 0, held = 0, error_beats = 0;
  uint64_t latency_sum = 0, latency_max = 0, latency_min = NEVER;
  void add(const ReadResult &r) {
    reads++;
    definite += r.verdict.definite_bytes;
    either += r.verdict.either_bytes;
    either_newest += r.verdict.either_newest;
    held += r.verdict.held_bytes;
    error_beats += r.verdict.error_beats;
    latency_sum += r.latency;
    latency_max = std::max(latency_max, r.latency);
    latency_min = std::min(latency_min, r.latency);
  }
  void print(const std::string &name) const {
    std::printf("%-28s reads %4d  bytes held %6d definite %6d either %5d (%d newest)  error beats %4d  "
                "latency %llu/%.1f/%llu\n",
                name.c_str(), reads, held, definite, either, either_newest, error_beats, (unsigned long long)latency_min,
                reads ? double(latency_sum) / reads : 0.0, (unsigned long long)latency_max);
  }
};

// Every distance from 0 to 8 in every group must have been reached, with held
// bytes at distances of 1 and more where the group writes any.
void check_distances(Harness &h, const std::vector<ReadResult> &results, bool need_held) {
  std::map<std::string, std::array<int, 9>> reached, held;
  for (const auto &r : results) {
    if (r.tag.distance < 0) continue;
    auto &row  = reached[r.tag.group];
    auto &hrow = held[r.tag.group];
    if (r.distance >= 0 && r.distance <= 8) {
      row[size_t(r.distance)]++;
      if (r.verdict.held_bytes) hrow[size_t(r.distance)]++;
    }
  }
  for (const auto &kv : reached) {
    std::string line = kv.first + ":";
    for (int d = 0; d <= 8; ++d) {
      line += " " + std::to_string(kv.second[size_t(d)]);
      if (!kv.second[size_t(d)]) h.fail("group " + kv.first + " reached no read at distance " + std::to_string(d));
      if (need_held && d && kv.first.find("none") == std::string::npos && !held[kv.first][size_t(d)])
        h.fail("group " + kv.first + " merged no held byte at distance " + std::to_string(d));
    }
    std::printf("distances %s\n", line.c_str());
  }
}

SubordinateConfig quiet_system(const Options &o) {
  SubordinateConfig s;
  s.seed       = o.seed;
  s.write_at_b = true;
  return s;
}

SubordinateConfig busy_system(const Options &o) {
  SubordinateConfig s = quiet_system(o);
  s.ready_chance      = 1.0 - o.backpressure;
  s.valid_chance      = 1.0 - o.backpressure / 2;
  s.latency_jitter    = 30;
  s.interleave        = true;
  s.garble_lanes      = true;
  return s;
}

std::vector<uint8_t> core_ready_pattern(const Options &o) {
  std::vector<uint8_t> p;
  if (o.core_backpressure <= 0) return p;
  Random rng(o.seed ^ 0x72656164);
  for (int k = 0; k < 97; ++k) p.push_back(!rng.chance(o.core_backpressure));
  return p;
}

uint64_t case_block(int index) { return CASE_BASE + uint64_t(index) * CASE_BYTES; }

// ----------------------------------------------------------------------------
// Distance: every strobe class and burst shape at distances 0 to 8
// ----------------------------------------------------------------------------
// The write covers words 2 to 5 of its block (WRAP: words 3, 0, 1, 2), and the
// read takes words 2 to 5, 0 to 3 or 4 to 7, so it meets the write exactly or
// in part.
AxiAx case_write(int shape, uint64_t block, uint8_t id) {
  switch (shape) {
    case 0: return burst(block + 16, 3, 3, BURST_INCR, id);
    case 1: return burst(block + 16, 3, 3, BURST_FIXED, id);
    case 2: return burst(block + 16, 7, 2, BURST_INCR, id);
    default: return burst(block + 24, 3, 3, BURST_WRAP, id);
  }
}

AxiAx case_read(int shape, int variant, uint64_t block, uint8_t id) {
  static const uint64_t starts[3] = {16, 0, 32};
  if (shape == 2 && variant == 0) return burst(block + 16, 7, 2, BURST_INCR, id);
  return burst(block + starts[variant % 3], 3, 3, BURST_INCR, id);
}

void test_merge_distance(const Options &o, int argc, char **argv, Failures &failures) {
  Builder b;
  Random  rng(o.seed);
  int     last = -1, index = 0;
  for (int s = 0; s < STROBE_CLASSES; ++s)
    for (int d = 0; d <= 8; ++d)
      for (int shape = 0; shape < 4; ++shape, ++index) {
        uint64_t block = case_block(index);
        AxiAx    wax   = case_write(shape, block, uint8_t(index % 16));
        int w = b.write(wax, make_beats(wax, Strobes(s), rng), last, Anchor::LAST_R, 4);
        last  = b.read_after(case_read(shape, index % 3, block, uint8_t((index + 5) % 16)), w, d,
                             strobe_name(Strobes(s)));
      }
  Bench bench(o, b, quiet_system(o), argc, argv);
  bench.start();
  if (bench.run(60000)) {
    auto results = bench.judge(0);
    check_distances(bench.h, results, true);
    Totals t, same_cycle;
    for (const auto &r : results) {
      t.add(r);
      if (r.distance == 0) same_cycle.add(r);
    }
    t.print("merge_distance");
    same_cycle.print("merge_distance at 0");
  }
  bench.adopt(failures);
}

// ----------------------------------------------------------------------------
// Several held writes to one word under different IDs
// ----------------------------------------------------------------------------
// Four writes to word 1 of the block under four IDs, each a beat or a burst
// with its own strobes, then reads at distances 0 to 8 after the last one. A
// read placed between the second and the third write must see the first two
// and may see the third, whose last beat comes after its address.
void test_merge_ids(const Options &o, int argc, char **argv, Failures &failures) {
  Builder b;
  Random  rng(o.seed);
  int     last = -1, index = 0;
  for (int d = 0; d <= 8; ++d)
    for (int round = 0; round < 4; ++round, ++index) {
      uint64_t block = case_block(index);
      int      w     = -1;
      for (int k = 0; k < 4; ++k) {
        uint8_t id = uint8_t((index * 4 + k * 5) % 16);
        AxiAx   ax;
        switch ((k + round) % 4) {
          case 0: ax = burst(block + 8, 0, 3, BURST_INCR, id); break;
          case 1: ax = burst(block, 3, 3, BURST_INCR, id); break;
          case 2: ax = burst(block + 8, 2, 3, BURST_FIXED, id); break;
          default: ax = burst(block + 8, 3, 1, BURST_INCR, id); break;
        }
        Strobes s = Strobes((k + round + d) % 5);
        if (s == Strobes::NONE) s = Strobes::RANDOM;
        int prev = w < 0 ? last : w;
        w        = b.write(ax, make_beats(ax, s, rng), prev, w < 0 ? Anchor::LAST_R : Anchor::LAST_W,
                           uint32_t(w < 0 ? 4 : round % 3));
        if (k == 1 && round == 3) b.read_after(burst(block, 1, 3, BURST_INCR, id), w, 1 + d % 3, "between");
      }
      last = b.read_after(burst(block + 8 * uint64_t(round % 2), 1, 3, BURST_INCR, uint8_t(index % 16)), w, d,
                          "four ids");
    }
  Bench bench(o, b, quiet_system(o), argc, argv);
  bench.start();
  if (bench.run(60000)) {
    auto results = bench.judge(0);
    std::vector<ReadResult> main;
    for (const auto &r : results)
      if (r.tag.group == "four ids") main.push_back(r);
    check_distances(bench.h, main, true);
    Totals t;
    for (const auto &r : results) t.add(r);
    t.print("merge_ids");
  }
  bench.adopt(failures);
}

// ----------------------------------------------------------------------------
// Error responses from the system
// ----------------------------------------------------------------------------
// Held writes in the SLVERR target and at an unmapped address, read back at
// distances 0 to 8 with every strobe class. The system answers each error
// beat with random data, which the core must see in every byte that no held
// write covers. A third group reads memory whose beats the system answers
// OKAY, SLVERR or DECERR by beat number.
constexpr uint64_t MIXED_BASE = MEM_BASE + 0x40000;

void error_beats(SubordinateConfig &s, uint64_t seed) {
  auto rng    = std::make_shared<Random>(seed ^ 0x657272);
  s.read_beat = [rng](const AxiAx &ar, int beat, uint64_t &data, uint8_t &resp) {
    uint64_t addr = beat_address(ar, beat);
    if (addr >= MIXED_BASE && addr < MIXED_BASE + 0x10000) {
      static const uint8_t cycle[3] = {RESP_OKAY, RESP_SLVERR, RESP_DECERR};
      resp = cycle[(uint64_t(beat) + (addr >> 7)) % 3];
    }
    if (resp != RESP_OKAY) data = rng->next();
  };
}

void test_merge_error(const Options &o, int argc, char **argv, Failures &failures) {
  Builder b;
  Random  rng(o.seed);
  int     last = -1, index = 0;
  const uint64_t bases[3] = {ERR_BASE, DECERR_ADDR, MIXED_BASE};
  const char    *names[3] = {"slverr", "decerr", "mixed"};
  for (int target = 0; target < 3; ++target)
    for (int s = 0; s < STROBE_CLASSES; ++s)
      for (int d = 0; d <= 8; ++d, ++index) {
        uint64_t block = bases[target] + uint64_t(index % 32) * CASE_BYTES;
        int      shape = (s + d) % 4;
        AxiAx    wax   = case_write(shape, block, uint8_t(index % 16));
        int w = b.write(wax, make_beats(wax, Strobes(s), rng), last, Anchor::LAST_R, 4);
        int variant = shape == 1 || shape == 3 ? d % 2 : d % 3;
        last = b.read_after(case_read(shape, variant, block, uint8_t((index + 3) % 16)), w, d,
                             std::string(names[target]) + " " + strobe_name(Strobes(s)));
      }
  SubordinateConfig system = quiet_system(o);
  error_beats(system, o.seed);
  Bench bench(o, b, system, argc, argv);
  bench.start(IDLE_TIMER, IDLE_PERIOD);
  if (bench.run(60000)) {
    auto results = bench.judge(1ull << SRC_SYS_WERR);
    check_distances(bench.h, results, true);
    std::map<std::string, Totals> totals;
    for (const auto &r : results) totals[r.tag.group.substr(0, r.tag.group.find(' '))].add(r);
    for (const auto &kv : totals) {
      kv.second.print("merge_error " + kv.first);
      if (!kv.second.error_beats) bench.h.fail("group " + kv.first + " saw no error beat");
    }
  }
  bench.adopt(failures);
}

// ----------------------------------------------------------------------------
// Epoch close during the read
// ----------------------------------------------------------------------------
// A software close is requested at offsets 0 to 16 cycles after the last W
// beat of a held write, and the read follows at distance 1, 3 or 6. The read
// is either taken before the halt, and merges the held bytes, or held at its
// address until the resume, and then meets the burst released but not yet
// acknowledged, because the system answers writes after 80 cycles.
void test_merge_close(const Options &o, int argc, char **argv, Failures &failures) {
  Builder b;
  Random  rng(o.seed);
  int     last = -1, index = 0;
  std::vector<std::pair<int, int>> closes;   // write item, offset
  for (int offset = 0; offset <= 16; ++offset)
    for (int shape = 0; shape < 2; ++shape, ++index) {
      uint64_t block = case_block(index);
      AxiAx    wax   = case_write(shape * 2, block, uint8_t(index % 16));
      Strobes strobes = Strobes((offset + shape) % STROBE_CLASSES);
      if (strobes == Strobes::NONE) strobes = Strobes::FULL;
      int w = b.write(wax, make_beats(wax, strobes, rng), last, Anchor::LAST_R, 40);
      static const int distances[3] = {1, 3, 6};
      last = b.read_after(case_read(shape * 2, index % 3, block, uint8_t(index % 16)), w, distances[index % 3],
                          "close");
      closes.push_back({w, offset});
    }
  SubordinateConfig system = quiet_system(o);
  system.write_latency     = 80;
  Bench bench(o, b, system, argc, argv);
  bench.start();
  size_t next = 0;
  uint64_t commits = 0;
  bool ok = bench.run(80000, [&] {
    if (next >= closes.size()) return;
    const ItemRecord &w = bench.engine(0).records()[size_t(closes[next].first)];
    if (w.last_w != NEVER && bench.h.now() >= w.last_w + uint64_t(closes[next].second)) {
      bench.h.apb_write(reg::CTRL, bench.h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
      next++;
    }
  });
  commits = bench.h.commits();
  if (ok) {
    auto results = bench.judge(0);
    Totals t;
    int    held = 0;
    for (const auto &r : results) {
      t.add(r);
      held += r.verdict.held_bytes > 0;
    }
    t.print("merge_close");
    std::printf("close requests %zu, commits during the script %llu, reads with held bytes %d of %zu\n",
                closes.size(), (unsigned long long)commits, held, results.size());
    if (held != int(results.size())) bench.h.fail("a read of the close test merged no held byte");
  }
  bench.adopt(failures);
}

// ----------------------------------------------------------------------------
// Seeded random mix
// ----------------------------------------------------------------------------
// Writes and reads on a 512-byte span under random IDs, shapes and strobes,
// each read at a random distance after the last write, against a system with
// backpressure, jitter and interleaved R beats, and closes at random times.
// With --errors a fifth of the traffic goes to the error targets and memory
// beats are answered with errors at random.
void test_merge_random(const Options &o, int argc, char **argv, Failures &failures) {
  Builder b;
  Random  rng(o.seed);
  int     ops = o.cycles ? int(o.cycles) : 1000;
  int     last = -1, last_write = -1;
  for (int k = 0; k < ops; ++k) {
    uint64_t base = MEM_BASE + 0x20000;
    if (o.errors && rng.below(5) == 0) base = rng.below(2) ? ERR_BASE : DECERR_ADDR;
    uint64_t block = base + uint64_t(rng.below(4)) * CASE_BYTES;
    uint8_t  id    = uint8_t(rng.below(16));
    AxiAx    ax;
    switch (rng.below(5)) {
      case 0: ax = burst(block + 8 * rng.below(16), 0, 3, BURST_INCR, id); break;
      case 1: ax = burst(block + 8 * rng.below(4), uint8_t(rng.below(12)), 3, BURST_INCR, id); break;
      case 2: ax = burst(block + 8 * rng.below(16), uint8_t(rng.below(4)), 3, BURST_FIXED, id); break;
      case 3: {
        static const uint8_t lens[4] = {1, 3, 7, 15};
        uint8_t len = lens[rng.below(4)];
        ax          = burst(block + 8 * rng.below(16), len, 3, BURST_WRAP, id);
        break;
      }
      default: {
        uint8_t size = uint8_t(rng.below(3));
        ax = burst(block + (uint64_t(rng.below(32)) << size), uint8_t(rng.below(16)), size, BURST_INCR, id);
        uint64_t first, end;
        burst_range(ax, first, end);
        if ((first & ~0x7full) != (end & ~0x7full)) ax.addr = block + (ax.addr & 7);
        break;
      }
    }
    bool write = last_write < 0 || rng.below(100) < 45;
    if (write) {
      last_write = b.write(ax, make_beats(ax, Strobes(rng.below(5)), rng), last,
                           last < 0 ? Anchor::START : Anchor::ADDRESS, rng.below(4));
      last       = last_write;
    } else if (rng.below(3)) {
      last = b.read_after(ax, last_write, int(rng.below(9)), "random");
    } else {
      last = b.read(ax, last, Anchor::ADDRESS, rng.below(3), "random");
    }
  }
  b.script->ready_pattern = core_ready_pattern(o);
  SubordinateConfig system = busy_system(o);
  system.write_latency     = 10;
  if (o.errors) {
    auto rng_beats     = std::make_shared<Random>(o.seed ^ 0x626561);
    system.read_beat   = [rng_beats](const AxiAx &, int, uint64_t &data, uint8_t &resp) {
      if (resp == RESP_OKAY && rng_beats->below(20) == 0) resp = rng_beats->below(2) ? RESP_SLVERR : RESP_DECERR;
      if (resp != RESP_OKAY) data = rng_beats->next();
    };
  }
  Bench bench(o, b, system, argc, argv);
  bench.start(uint32_t(o.filter == "short" ? 700 : 20000), 0);
  Random close_rng(o.seed ^ 0x636c6f);
  uint64_t next_close = 600 + close_rng.below(600);
  bool ok = bench.run(120000, [&] {
    if (bench.h.now() >= next_close) {
      bench.h.apb_write(reg::CTRL, bench.h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
      next_close = bench.h.now() + 400 + close_rng.below(1200);
    }
  });
  if (ok) {
    auto results = bench.judge(o.errors ? 1ull << SRC_SYS_WERR : 0);
    Totals t;
    int    held = 0;
    for (const auto &r : results) {
      t.add(r);
      held += r.verdict.held_bytes > 0;
    }
    t.print("merge_random");
    std::printf("reads with held bytes %d of %zu, commits %llu\n", held, results.size(),
                (unsigned long long)bench.h.commits());
    if (held * 4 < int(results.size())) bench.h.fail("fewer than a quarter of the reads merged a held byte");
  }
  bench.adopt(failures);
}

// ----------------------------------------------------------------------------
// Held RAM port taken between two beats into one word
// ----------------------------------------------------------------------------
// Read A returns 16 beats while the core drops RREADY in a fixed pattern, so
// its return takes the held RAM port for single cycles with gaps of one or
// two. Read B merges a burst with several beats into one word (FIXED, or
// narrow INCR) and is placed 20 to 70 cycles after A, so that its merge
// beats meet A's return at every phase.
void test_merge_bypass(const Options &o, int argc, char **argv, Failures &failures) {
  Builder b;
  Random  rng(o.seed);
  int     last = -1, index = 0;
  for (int offset = 20; offset <= 70; offset += 1, ++index) {
    uint64_t block = case_block(index);
    AxiAx    held_a = burst(block, 15, 3, BURST_INCR, 1);
    int      wa     = b.write(held_a, make_beats(held_a, Strobes::ALTERNATE, rng), last, Anchor::LAST_R, 6);
    AxiAx    held_b;
    switch (index % 3) {
      case 0: held_b = burst(block + 0x1000 + 24, 3, 3, BURST_FIXED, 2); break;
      case 1: held_b = burst(block + 0x1000 + 24, 7, 0, BURST_INCR, 3); break;
      default: held_b = burst(block + 0x1000 + 24, 3, 1, BURST_INCR, 4); break;
    }
    int wb = b.write(held_b, make_beats(held_b, Strobes(index % 2 ? Strobes::RANDOM : Strobes::SINGLE), rng), wa,
                     Anchor::LAST_W, 1);
    int ra = b.read_after(burst(block, 15, 3, BURST_INCR, 5), wb, 2, "return");
    last   = b.read(burst(block + 0x1000 + 16, 2, 3, BURST_INCR, 6), ra, Anchor::ADDRESS, uint32_t(offset),
                    "one word");
  }
  static const std::vector<uint8_t> patterns[4] = {{1, 0}, {1, 0, 0}, {1, 1, 0}, {1, 0, 1, 0, 0}};
  b.script->ready_pattern = patterns[(o.filter.empty() ? 0 : std::atoi(o.filter.c_str())) % 4];
  Bench bench(o, b, quiet_system(o), argc, argv);
  bench.start();
  if (bench.run(60000)) {
    auto results = bench.judge(0);
    Totals ta, tb;
    for (const auto &r : results) (r.tag.group == "return" ? ta : tb).add(r);
    ta.print("merge_bypass return");
    tb.print("merge_bypass one word");
    if (!tb.held) bench.h.fail("no held byte merged into the one-word reads");
  }
  bench.adopt(failures);
}

// ----------------------------------------------------------------------------
// Latency of reads that wait on held writes
// ----------------------------------------------------------------------------
// A 16-beat read of one 128-byte block over 0, 1, 2, 4, 8 and 16 held 16-beat
// writes to that block, and single-beat reads over 1, 8 and 32 held one-beat
// writes to their word, each read taken alone after its writes, then eight
// reads in flight over four held bursts each. The latency counts from the AR
// handshake to the last R at core 0. The beats of one read must follow each
// other in consecutive cycles, because the core is always ready and the
// system sends every burst without gaps.
void test_merge_latency(const Options &o, int argc, char **argv, Failures &failures) {
  Builder b;
  Random  rng(o.seed);
  int     last = -1, index = 0;
  std::vector<std::string> labels;
  auto group = [&](const std::string &name, int writes, int beats) {
    for (int rep = 0; rep < 3; ++rep, ++index) {
      uint64_t block = case_block(index);
      int      w     = -1;
      for (int k = 0; k < writes; ++k) {
        AxiAx ax = beats == 16 ? burst(block, 15, 3, BURST_INCR, uint8_t(k % 16))
                               : burst(block + 8, 0, 3, BURST_INCR, uint8_t(k % 16));
        w = b.write(ax, make_beats(ax, Strobes::RANDOM, rng), w < 0 ? last : w, w < 0 ? Anchor::LAST_R : Anchor::LAST_W,
                    w < 0 ? 8 : 0);
      }
      AxiAx rax = beats == 16 ? burst(block, 15, 3, BURST_INCR, 9) : burst(block + 8, 0, 3, BURST_INCR, 9);
      // Writes need their early B before the read, so that the read waits on
      // the merge alone and not on the ingress.
      last = w < 0 ? b.read(rax, last, Anchor::LAST_R, 8, name) : b.read(rax, w, Anchor::RESPONSE, 1, name);
    }
  };
  group("16 beats over 0", 0, 16);
  group("16 beats over 1", 1, 16);
  group("16 beats over 2", 2, 16);
  group("16 beats over 4", 4, 16);
  group("16 beats over 8", 8, 16);
  group("16 beats over 16", 16, 16);
  group("1 beat over 1", 1, 1);
  group("1 beat over 8", 8, 1);
  group("1 beat over 32", 32, 1);
  // Eight reads in flight
  for (int k = 0; k < 8; ++k, ++index) {
    uint64_t block = case_block(index);
    int      w     = -1;
    for (int j = 0; j < 4; ++j) {
      AxiAx ax = burst(block, 15, 3, BURST_INCR, uint8_t((k + j) % 16));
      w = b.write(ax, make_beats(ax, Strobes::ALTERNATE, rng), w < 0 ? last : w, w < 0 ? Anchor::LAST_R : Anchor::LAST_W,
                  w < 0 ? 8 : 0);
      last = w;
    }
  }
  int wlast = last;
  for (int k = 0; k < 8; ++k)
    last = b.read(burst(case_block(index - 8 + k), 15, 3, BURST_INCR, uint8_t(k)), k ? last : wlast,
                  k ? Anchor::ADDRESS : Anchor::RESPONSE, k ? 0 : 1, "8 in flight over 4");

  Bench bench(o, b, quiet_system(o), argc, argv);
  bench.start();
  if (bench.run(60000)) {
    auto results = bench.judge(0);
    std::map<std::string, Totals> totals;
    std::vector<std::string> order;
    for (const auto &r : results) {
      if (!totals.count(r.tag.group)) order.push_back(r.tag.group);
      totals[r.tag.group].add(r);
      const auto &beats = bench.engine(0).records()[size_t(r.item)].r;
      for (size_t n = 1; n < beats.size(); ++n)
        if (beats[n].cycle != beats[n - 1].cycle + 1) {
          bench.h.fail("read " + to_string(b.script->items[size_t(r.item)].ax) + " beat " + std::to_string(n) +
                       " at cycle " + std::to_string(beats[n].cycle) + ", one cycle after " +
                       std::to_string(beats[n - 1].cycle) + " expected");
          break;
        }
    }
    for (const auto &name : order) totals[name].print("latency " + name);
  }
  bench.adopt(failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct MergeRegistrar {
  MergeRegistrar() {
    auto &r             = test_registry();
    r["merge_distance"] = test_merge_distance;
    r["merge_ids"]      = test_merge_ids;
    r["merge_error"]    = test_merge_error;
    r["merge_close"]    = test_merge_close;
    r["merge_random"]   = test_merge_random;
    r["merge_bypass"]   = test_merge_bypass;
    r["merge_latency"]  = test_merge_latency;
  }
} merge_registrar;

}  // namespace
