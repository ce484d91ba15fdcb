// ============================================================================
// tests_ports_cbuf.cpp  Commit-buffer behaviour seen at the system ports
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint32_t QUIET_TIMER  = 100000;
constexpr uint32_t QUIET_PERIOD = 0xffff;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// ----------------------------------------------------------------------------
// Scripts
// ----------------------------------------------------------------------------
AxiAx burst(uint64_t addr, uint8_t len, uint8_t id, uint8_t lock = 0) {
  AxiAx ax;
  ax.id   = id;
  ax.addr = addr;
  ax.len  = len;
  ax.lock = lock;
  return ax;
}

std::vector<AxiW> full_beats(const AxiAx &ax, Random &rng) {
  std::vector<AxiW> beats;
  for (int n = 0; n <= ax.len; ++n) {
    AxiW w;
    w.data = rng.next();
    w.strb = 0xff;
    w.last = n == ax.len;
    beats.push_back(w);
  }
  return beats;
}

struct Script {
  std::shared_ptr<BusScript> bus = std::make_shared<BusScript>();

  int add(bool write, const AxiAx &ax, const std::vector<AxiW> &beats, int after, Anchor anchor,
          uint32_t delay) {
    ScriptItem item;
    item.write  = write;
    item.ax     = ax;
    item.beats  = beats;
    item.after  = after;
    item.anchor = after < 0 ? Anchor::START : anchor;
    item.delay  = delay;
    bus->items.push_back(item);
    return int(bus->items.size()) - 1;
  }
  int read(const AxiAx &ax, int after = -1, Anchor anchor = Anchor::START, uint32_t delay = 0) {
    return add(false, ax, {}, after, anchor, delay);
  }
  int write(const AxiAx &ax, const std::vector<AxiW> &beats, int after = -1, Anchor anchor = Anchor::START,
            uint32_t delay = 0) {
    return add(true, ax, beats, after, anchor, delay);
  }
  const ScriptItem &item(int index) const { return bus->items[size_t(index)]; }
};

SubordinateConfig port_system(const Options &o) {
  SubordinateConfig s;
  s.seed      = o.seed;
  s.exclusive = true;
  return s;
}

// Applies the beats of a write to an image
void apply_write(MemoryImage &image, const ScriptItem &item) {
  for (int n = 0; n <= item.ax.len; ++n)
    image.write(beat_address(item.ax, n) & ~7ull, item.beats[size_t(n)].data, item.beats[size_t(n)].strb);
}

// ----------------------------------------------------------------------------
// System port log
// ----------------------------------------------------------------------------
struct PortLog {
  struct Address {
    AxiAx    ax;
    uint64_t cycle;
  };
  struct Beat {
    AxiW     w;
    uint64_t cycle;
  };
  std::array<std::vector<Address>, 2> reads, writes;
  std::array<std::vector<Beat>, 2>    beats;
  std::array<std::vector<uint8_t>, 2> b_resp, r_resp;

  void step(const Harness &h) {
    uint64_t cycle = h.now() - 1;
    for (int port = 0; port < 2; ++port) {
      const AxiReq &req = h.system_request(port);
      const AxiRsp &rsp = h.system_response(port);
      if (req.ar_valid && rsp.ar_ready) reads[size_t(port)].push_back({req.ar, cycle});
      if (req.aw_valid && rsp.aw_ready) writes[size_t(port)].push_back({req.aw, cycle});
      if (req.w_valid && rsp.w_ready) beats[size_t(port)].push_back({req.w, cycle});
      if (rsp.b_valid && req.b_ready) b_resp[size_t(port)].push_back(rsp.b_resp);
      if (rsp.r_valid && req.r_ready && rsp.r_last) r_resp[size_t(port)].push_back(rsp.r_resp);
    }
  }
  const Address *read_of(int port, uint64_t addr) const {
    for (const auto &r : reads[size_t(port)])
      if (r.ax.addr == addr) return &r;
    return nullptr;
  }
  // Latest write to an address
  const Address *write_of(int port, uint64_t addr) const {
    const Address *found = nullptr;
    for (const auto &w : writes[size_t(port)])
      if (w.ax.addr == addr) found = &w;
    return found;
  }
};

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
const ScriptEngine &engine(const Harness &h, int core) { return *h.core(core).script_engine(); }

void quiet_power_up(Harness &h, bool ni_device = false) {
  power_up(h, [&] {
    h.apb_write(reg::EPOCH_TIMER, QUIET_TIMER);
    h.apb_write(reg::SELFTEST_PERIOD, QUIET_PERIOD);
    if (ni_device) {
      h.apb_write(reg::REGION_BASE, uint32_t(NIDEV_BASE >> 12));
      h.apb_write(reg::REGION_LIMIT, uint32_t((NIDEV_BASE + NIDEV_SIZE - 1) >> 12));
      h.apb_write(reg::REGION_EN, 1);
    }
  });
}

bool started(Harness &h) {
  return h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                     "start-up with the fence open");
}

bool close_epoch(Harness &h, uint64_t limit) {
  uint64_t before = h.commits();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
  return h.run_until([&] { return h.commits() > before; }, limit, "the closing commit");
}

bool drain(Harness &h) {
  return h.run_until([&] { return h.release().unreleased() == 0 && h.system_port(0).idle(); }, 5000,
                     "the release drain");
}

void check_memory(Harness &h, const std::string &where, const MemoryImage &got, const MemoryImage &expected) {
  auto differences = got.differences(expected);
  if (!differences.empty())
    h.fail(where + " memory at " + hex(differences[0]) + " is " + hex(got.read(differences[0])) + ", expected " +
           hex(expected.read(differences[0])));
}

void check_status(Harness &h) {
  if (h.failstop()) h.fail("fail-stop");
  uint64_t status = h.fault_status();
  if (status) h.fail("fault status " + hex(status));
}

void script_errors(Harness &h) {
  for (int c = 0; c < 2; ++c)
    for (const auto &e : engine(h, c).errors) h.fail("core " + std::to_string(c) + " script: " + e);
}

void adopt(Harness &h, Failures &failures, const std::string &prefix = "") {
  for (const auto &f : h.failures()) failures.push_back(f.rfind(prefix, 0) == 0 ? f : prefix + f);
}

// Write traffic of one case: B beats in bursts of up to L beats, written
// B or B/L in --filter
struct StallCase {
  int beats;
  int burst_beats;
};

std::vector<StallCase> stall_cases(const Options &o) {
  std::vector<StallCase> cases;
  std::stringstream list(o.filter);
  std::string word;
  while (std::getline(list, word, ',')) {
    if (word.empty()) continue;
    size_t slash = word.find('/');
    int length   = slash == std::string::npos ? 16 : std::atoi(word.c_str() + slash + 1);
    cases.push_back({std::atoi(word.c_str()), std::max(1, std::min(length, 16))});
  }
  if (cases.empty()) cases = {{16, 16}, {33, 16}, {48, 16}, {63, 16}, {64, 16}, {97, 16}, {129, 16}};
  return cases;
}

// ============================================================================
// Reads held behind a stalled system AR
// ============================================================================
constexpr uint64_t STALL_READ_PAGE  = MEM_BASE + 0x30000;
constexpr uint64_t STALL_WRITE_PAGE = MEM_BASE + 0x40000;
constexpr uint64_t PAGE_BYTES       = 0x1000;
constexpr uint64_t AR_RELEASE_DELAY = 100;

// The writes follow the second read's address, or with writes_first start
// with the reads, so that their W beats run on past both read addresses.
void read_stall_case(const Options &o, const StallCase &traffic, bool writes_first, int argc, char **argv,
                     Failures &failures) {
  Script script;
  int beats = traffic.beats;
  Random rng(o.seed * 131 + uint64_t(beats));
  int first  = script.read(burst(STALL_READ_PAGE, 3, 1));
  int second = script.read(burst(STALL_READ_PAGE + PAGE_BYTES, 3, 2));
  std::vector<int> writes;
  for (int left = beats, k = 0; left > 0; left -= traffic.burst_beats, ++k) {
    AxiAx ax = burst(STALL_WRITE_PAGE + uint64_t(k) * 0x100, uint8_t(std::min(left, traffic.burst_beats) - 1), 5);
    writes.push_back(k || writes_first ? script.write(ax, full_beats(ax, rng))
                                       : script.write(ax, full_beats(ax, rng), second, Anchor::ADDRESS, 1));
  }

  Harness h(o, script_program(o, script.bus), port_system(o), argc, argv);
  PortLog log;
  h.system_port(0).hold_ar_ready(true);
  quiet_power_up(h);
  h.set_observer([&] { log.step(h); });
  std::string name = "B=" + std::to_string(beats) + "/" + std::to_string(traffic.burst_beats) + ": ";
  bool answered    = false;

  if (started(h)) {
    const auto &records = engine(h, 0).records();
    bool stored         = h.run_until(
        [&] {
          for (int w : writes)
            if (records[size_t(w)].response == NEVER) return false;
          return records[size_t(second)].address != NEVER;
        },
        4000, "the early B of every write");
    if (stored) {
      h.run(AR_RELEASE_DELAY);
      uint64_t released = h.now();
      h.system_port(0).hold_ar_ready(false);
      for (uint64_t n = 0; n < 2000 && !answered; ++n) {
        answered = engine(h, 0).done() && engine(h, 1).done();
        if (!answered) h.cycle();
      }
      for (int r : {first, second}) {
        const ItemRecord &rec = records[size_t(r)];
        const AxiAx &ax       = script.item(r).ax;
        if (rec.local_last != NEVER) continue;
        const auto *sent = log.read_of(0, ax.addr);
        h.fail(name + "read " + to_string(ax) + " accepted at cycle " + std::to_string(rec.address) + ", " +
               (sent ? "issued at cycle " + std::to_string(sent->cycle) + " and never answered"
                     : "never issued on system port 0 after ARREADY rose at cycle " + std::to_string(released)));
      }
    }
  }

  // Read data from the untouched pages, and the held writes in memory
  MemoryImage expected(o.seed | 1);
  if (answered) {
    for (int c = 0; c < 2; ++c)
      for (int r : {first, second}) {
        const AxiAx &ax = script.item(r).ax;
        const auto &got = engine(h, c).records()[size_t(r)].r;
        for (size_t n = 0; n < got.size(); ++n) {
          uint64_t want = expected.read(beat_address(ax, int(n)) & ~7ull);
          if (got[n].data != want || got[n].resp != RESP_OKAY) {
            h.fail(name + "core " + std::to_string(c) + " read " + hex(ax.addr) + " beat " + std::to_string(n) +
                   " gave " + hex(got[n].data) + " resp " + std::to_string(got[n].resp) + ", expected " + hex(want));
            break;
          }
        }
      }
    for (int w : writes) apply_write(expected, script.item(w));
    if (close_epoch(h, 5000) && drain(h)) {
      h.run(50);
      h.release().final_check();
      check_memory(h, name + "system", h.space().memory, expected);
    }
    check_status(h);
  }
  script_errors(h);
  h.check_no_corruption();
  std::printf("beats %3d  bursts %3zu  reads %s\n", beats, writes.size(), answered ? "answered" : "not answered");
  adopt(h, failures, name);
}

void test_cbuf_read_stall(const Options &o, int argc, char **argv, Failures &failures) {
  for (const auto &traffic : stall_cases(o)) read_stall_case(o, traffic, false, argc, argv, failures);
}

void test_cbuf_read_stall_ahead(const Options &o, int argc, char **argv, Failures &failures) {
  for (const auto &traffic : stall_cases(o)) read_stall_case(o, traffic, true, argc, argv, failures);
}

// ============================================================================
// Exclusive accesses in lock mode and in split mode
// ============================================================================
constexpr uint64_t LOCK_WORD  = MEM_BASE + 0x50000;
constexpr uint64_t SPLIT_WORD = MEM_BASE + 0x51000;
constexpr uint64_t LOST_WORD  = MEM_BASE + 0x52000;
// Core-local cycle at which the split-mode accesses start, after the split
// entry has completed
constexpr uint32_t SPLIT_START = 4000;

void test_cbuf_exclusive(const Options &o, int argc, char **argv, Failures &failures) {
  Script script;
  Random rng(o.seed * 977);

  // Lock mode: exclusive read, then exclusive write of the same word
  AxiAx lock_ax   = burst(LOCK_WORD, 0, 3, 1);
  int lock_read   = script.read(lock_ax);
  int lock_write  = script.write(lock_ax, full_beats(lock_ax, rng), lock_read, Anchor::LAST_R, 2);

  // Split mode: a pair that succeeds, then a pair broken by a plain write
  AxiAx split_ax  = burst(SPLIT_WORD, 0, 6, 1);
  AxiAx lost_ax   = burst(LOST_WORD, 0, 7, 1);
  AxiAx plain_ax  = burst(LOST_WORD, 0, 8);
  int split_read  = script.read(split_ax, -1, Anchor::START, SPLIT_START);
  int split_write = script.write(split_ax, full_beats(split_ax, rng), split_read, Anchor::LAST_R, 2);
  int lost_read   = script.read(lost_ax, split_write, Anchor::RESPONSE, 2);
  int plain_write = script.write(plain_ax, full_beats(plain_ax, rng), lost_read, Anchor::LAST_R, 2);
  int lost_write  = script.write(lost_ax, full_beats(lost_ax, rng), plain_write, Anchor::RESPONSE, 2);

  Harness h(o, script_program(o, script.bus), port_system(o), argc, argv);
  PortLog log;
  quiet_power_up(h);
  h.set_observer([&] { log.step(h); });
  auto record = [&](int core, int item) -> const ItemRecord & { return engine(h, core).records()[size_t(item)]; };
  auto r_resp = [&](int core, int item) { return record(core, item).r.empty() ? 0xff : record(core, item).r[0].resp; };

  // Lock mode
  MemoryImage expected(o.seed | 1);
  if (!started(h)) {
    adopt(h, failures);
    return;
  }
  bool lock_done = h.run_until(
      [&] { return record(0, lock_write).response != NEVER && record(1, lock_write).response != NEVER; }, 2000,
      "the lock-mode exclusive pair");
  if (lock_done) {
    for (int c = 0; c < 2; ++c) {
      std::string core = "lock mode, core " + std::to_string(c);
      if (r_resp(c, lock_read) != RESP_OKAY)
        h.fail(core + ": exclusive read answered " + std::to_string(r_resp(c, lock_read)) + ", expected OKAY");
      if (record(c, lock_write).b_resp != RESP_OKAY)
        h.fail(core + ": exclusive write answered " + std::to_string(record(c, lock_write).b_resp) +
               ", expected OKAY");
    }
    apply_write(expected, script.item(lock_write));
    if (close_epoch(h, 3000) && drain(h)) {
      h.run(50);
      h.release().final_check();
      const auto *ar = log.read_of(0, LOCK_WORD);
      const auto *aw = log.write_of(0, LOCK_WORD);
      if (!ar || ar->ax.lock) h.fail("lock mode: exclusive read left system port 0 with ARLOCK " +
                                     std::string(ar ? "1" : "missing"));
      if (!aw || aw->ax.lock) h.fail("lock mode: exclusive write left system port 0 with AWLOCK " +
                                     std::string(aw ? "1" : "missing"));
      check_memory(h, "lock mode, system", h.space().memory, expected);
    }
  }
  check_status(h);
  size_t lock_failures = h.failures().size();
  std::printf("lock mode   %zu failures\n", lock_failures);

  // Split mode
  h.expect_split_entry();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  if (h.run_until([&] { return h.apb_read(reg::STATUS, false).data & reg::STATUS_MODE; }, 2000, "split mode")) {
    h.set_split(true);
    uint64_t entered = h.now();
    bool split_done  = h.run_until(
        [&] { return record(0, lost_write).response != NEVER && record(1, lost_write).response != NEVER; }, 6000,
        "the split-mode exclusive pairs");
    if (record(0, split_read).address != NEVER && record(0, split_read).address < entered)
      h.fail("split-mode script started at cycle " + std::to_string(record(0, split_read).address) +
             ", before split mode at cycle " + std::to_string(entered));
    if (split_done) {
      MemoryImage port1 = expected;
      for (int c = 0; c < 2; ++c) {
        std::string core = "split mode, core " + std::to_string(c);
        if (r_resp(c, split_read) != RESP_EXOKAY || r_resp(c, lost_read) != RESP_EXOKAY)
          h.fail(core + ": exclusive reads answered " + std::to_string(r_resp(c, split_read)) + " and " +
                 std::to_string(r_resp(c, lost_read)) + ", expected EXOKAY from the system");
        if (record(c, split_write).b_resp != RESP_EXOKAY)
          h.fail(core + ": successful exclusive write answered " + std::to_string(record(c, split_write).b_resp) +
                 ", expected EXOKAY");
        if (record(c, lost_write).b_resp != RESP_OKAY)
          h.fail(core + ": failed exclusive write answered " + std::to_string(record(c, lost_write).b_resp) +
                 ", expected OKAY");
        for (uint64_t addr : {SPLIT_WORD, LOST_WORD}) {
          const auto *ar = log.read_of(c, addr);
          const auto *aw = log.write_of(c, addr);
          if (!ar || !ar->ax.lock) h.fail(core + ": exclusive read of " + hex(addr) + " not on system port " +
                                          std::to_string(c) + " with ARLOCK 1");
          if (!aw || !aw->ax.lock)
            h.fail(core + ": exclusive write of " + hex(addr) + " not on system port " + std::to_string(c) +
                   " with AWLOCK 1");
        }
      }
      apply_write(expected, script.item(split_write));
      apply_write(expected, script.item(plain_write));
      apply_write(port1, script.item(split_write));
      apply_write(port1, script.item(plain_write));
      h.run(50);
      check_memory(h, "split mode, port 0", h.space().memory, expected);
      check_memory(h, "split mode, port 1", h.split_space().memory, port1);
    }
  }
  check_status(h);
  std::printf("split mode  %zu failures\n", h.failures().size() - lock_failures);
  script_errors(h);
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Fail-stop with a W beat waiting for WREADY
// ============================================================================
constexpr uint64_t STOP_PAGE  = MEM_BASE + 0x60000;
constexpr uint64_t W_HELD     = 20;
constexpr uint64_t STOP_DRAIN = 300;

// Released writes by default, or with --filter ni one unbuffered write to
// a non-idempotent region, which leaves without an epoch close
void test_cbuf_failstop_w(const Options &o, int argc, char **argv, Failures &failures) {
  Script script;
  Random rng(o.seed * 7919);
  bool ni = o.filter == "ni";
  std::vector<int> writes;
  for (int k = 0; k < (ni ? 1 : 2); ++k) {
    AxiAx ax = burst((ni ? NIDEV_BASE : STOP_PAGE) + uint64_t(k) * 0x100, 15, 4);
    writes.push_back(script.write(ax, full_beats(ax, rng)));
  }

  Harness h(o, script_program(o, script.bus), port_system(o), argc, argv);
  PortLog log;
  h.system_port(0).hold_w_ready(true);
  quiet_power_up(h, ni);

  // Payload of the beat presented when the source is injected
  bool     armed = false, changed = false;
  AxiW     presented;
  uint64_t stop_cycle = NEVER;
  h.set_observer([&] {
    log.step(h);
    const AxiReq &req = h.system_request(0);
    const AxiRsp &rsp = h.system_response(0);
    if (!armed || changed || !req.w_valid) return;
    if (!(req.w == presented)) {
      changed = true;
      h.fail("presented W beat changed before its handshake at cycle " + std::to_string(h.now() - 1) +
             ": WSTRB " + hex(presented.strb) + " to " + hex(req.w.strb) + ", WDATA " + hex(presented.data) +
             " to " + hex(req.w.data) + ", WLAST " + std::to_string(presented.last) + " to " +
             std::to_string(req.w.last));
    }
    if (rsp.w_ready) armed = false;
  });

  if (started(h)) {
    bool stored = ni || h.run_until(
        [&] {
          for (int w : writes)
            if (engine(h, 0).records()[size_t(w)].response == NEVER) return false;
          return true;
        },
        2000, "the early B of both writes");
    if (stored && (ni || close_epoch(h, 3000)) &&
        h.run_until([&] { return h.system_request(0).w_valid; }, 3000, "a W beat on system port 0")) {
      h.run(5);
      presented = h.system_request(0).w;
      armed     = true;
      size_t before = log.beats[0].size();
      h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_SELFTEST);
      if (h.run_until([&] { return h.failstop(); }, 200, "fail-stop")) stop_cycle = h.now();
      h.run(W_HELD);
      h.system_port(0).hold_w_ready(false);
      h.run(STOP_DRAIN);

      // The presented beat leaves as it was, and every later one with zero strobes
      const auto &beats = log.beats[0];
      if (beats.size() <= before) {
        h.fail("presented W beat never took its handshake");
      } else {
        const AxiW &first = beats[before].w;
        if (!(first == presented))
          h.fail("presented beat left with WSTRB " + hex(first.strb) + " WDATA " + hex(first.data) +
                 ", presented with WSTRB " + hex(presented.strb) + " WDATA " + hex(presented.data));
        for (size_t n = before + 1; n < beats.size(); ++n)
          if (beats[n].w.strb) {
            h.fail("W beat at cycle " + std::to_string(beats[n].cycle) + " after fail-stop has WSTRB " +
                   hex(beats[n].w.strb));
            break;
          }
      }
      for (const auto &aw : log.writes[0])
        if (stop_cycle != NEVER && aw.cycle >= stop_cycle)
          h.fail("AW " + to_string(aw.ax) + " accepted at cycle " + std::to_string(aw.cycle) + " in fail-stop");
      if (h.system_request(0).w_valid) h.fail("W still valid " + std::to_string(STOP_DRAIN) + " cycles after WREADY rose");
      if (!h.failstop()) h.fail("no fail-stop after the injection");
      std::printf("presented beat WSTRB %s, %zu beats after it, fail-stop at cycle %llu\n", hex(presented.strb).c_str(),
                  beats.size() > before ? beats.size() - before - 1 : 0, (unsigned long long)stop_cycle);
    }
  }
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct PortsCbufRegistrar {
  PortsCbufRegistrar() {
    auto &r                     = test_registry();
    r["cbuf_read_stall"]        = test_cbuf_read_stall;
    r["cbuf_read_stall_ahead"]  = test_cbuf_read_stall_ahead;
    r["cbuf_exclusive"]         = test_cbuf_exclusive;
    r["cbuf_failstop_w"]        = test_cbuf_failstop_w;
  }
} ports_cbuf_registrar;

}  // namespace
