// ============================================================================
// tests_failstop_reset.cpp  Resets after fail-stop, and the first accesses
// ============================================================================

#include <array>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint32_t QUIET_TIMER  = 100000;
constexpr uint32_t QUIET_PERIOD = 0xffff;
// Delay of a script item that waits until the test releases it
constexpr uint32_t HELD         = 1u << 30;

constexpr uint64_t SPLIT_PAGE = MEM_BASE + 0x70000;
constexpr uint64_t STOP_PAGE  = MEM_BASE + 0x71000;
constexpr uint64_t FIRST_PAGE = MEM_BASE + 0x72000;
constexpr uint64_t AGAIN_PAGE = MEM_BASE + 0x73000;
constexpr uint64_t NI_WORD    = NIDEV_BASE + 0x40;

constexpr int      SPLIT_BURSTS     = 4;
constexpr int      SPLIT_DRAINED    = 2;
constexpr uint64_t RESET_CYCLES     = 20;
constexpr uint64_t REF_RESET_CYCLES = 30;
constexpr uint64_t REF_RESET_READ   = 20;
constexpr uint32_t WDT_MAX_VALUE    = 0x123456;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// ----------------------------------------------------------------------------
// Scripts
// ----------------------------------------------------------------------------
AxiAx burst(uint64_t addr, uint8_t len, uint8_t id) {
  AxiAx ax;
  ax.id   = id;
  ax.addr = addr;
  ax.len  = len;
  return ax;
}

// Partial strobes on every beat, so that a beat's own strobes show in memory
std::vector<AxiW> sparse_beats(const AxiAx &ax, Random &rng) {
  std::vector<AxiW> beats;
  for (int n = 0; n <= ax.len; ++n) {
    AxiW w;
    w.data = rng.next();
    w.strb = uint8_t(rng.next());
    if (w.strb == 0 || w.strb == 0xff) w.strb = 0x3c;
    w.last = n == ax.len;
    beats.push_back(w);
  }
  return beats;
}

struct Script {
  std::shared_ptr<BusScript> bus = std::make_shared<BusScript>();

  int add(bool write, const AxiAx &ax, const std::vector<AxiW> &beats, uint32_t delay, int after, Anchor anchor) {
    ScriptItem item;
    item.write  = write;
    item.ax     = ax;
    item.beats  = beats;
    item.delay  = delay;
    item.after  = after;
    item.anchor = after < 0 ? Anchor::START : anchor;
    bus->items.push_back(item);
    return int(bus->items.size()) - 1;
  }
  int write(const AxiAx &ax, const std::vector<AxiW> &beats, uint32_t delay = 0, int after = -1,
            Anchor anchor = Anchor::START) {
    return add(true, ax, beats, delay, after, anchor);
  }
  int read(const AxiAx &ax, uint32_t delay = 0) { return add(false, ax, {}, delay, -1, Anchor::START); }
  const ScriptItem &item(int index) const { return bus->items[size_t(index)]; }

  // The engines read the items in every cycle, so an item whose delay is
  // cleared is presented from the next running cycle on.
  void release(int index) { bus->items[size_t(index)].delay = 0; }
};

SubordinateConfig port_system(const Options &o) {
  SubordinateConfig s;
  s.seed = o.seed;
  return s;
}

const ScriptEngine &engine(const Harness &h, int core) { return *h.core(core).script_engine(); }

const ItemRecord *record(const Harness &h, int core, int item) {
  const auto &records = engine(h, core).records();
  return size_t(item) < records.size() ? &records[size_t(item)] : nullptr;
}

void apply_write(MemoryImage &image, const ScriptItem &item) {
  for (int n = 0; n <= item.ax.len; ++n)
    image.write(beat_address(item.ax, n) & ~7ull, item.beats[size_t(n)].data, item.beats[size_t(n)].strb);
}

void apply_beat(MemoryImage &image, const ScriptItem &item, int beat) {
  image.write(beat_address(item.ax, beat) & ~7ull, item.beats[size_t(beat)].data, item.beats[size_t(beat)].strb);
}

// ----------------------------------------------------------------------------
// System port log and watches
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
  struct Mark {
    std::array<size_t, 2> writes{0, 0}, reads{0, 0}, beats{0, 0};
  };
  std::array<std::vector<Address>, 2> writes, reads;
  std::array<std::vector<Beat>, 2>    beats;

  void step(const Harness &h) {
    uint64_t cycle = h.now() - 1;
    for (int port = 0; port < 2; ++port) {
      const AxiReq &req = h.system_request(port);
      const AxiRsp &rsp = h.system_response(port);
      if (req.aw_valid && rsp.aw_ready) writes[size_t(port)].push_back({req.aw, cycle});
      if (req.ar_valid && rsp.ar_ready) reads[size_t(port)].push_back({req.ar, cycle});
      if (req.w_valid && rsp.w_ready) beats[size_t(port)].push_back({req.w, cycle});
    }
  }
  Mark mark() const {
    Mark m;
    for (size_t port = 0; port < 2; ++port) {
      m.writes[port] = writes[port].size();
      m.reads[port]  = reads[port].size();
      m.beats[port]  = beats[port].size();
    }
    return m;
  }
};

// Beat that a port presents when fail-stop starts, kept until its handshake
struct HeldBeat {
  bool armed = false;
  bool taken = false;
  AxiW w;
};

struct Watch {
  PortLog log;
  std::array<HeldBeat, 2> held;

  // First running cycle of core 0 after a block reset, and its first requests
  bool     after_reset = false;
  uint64_t resumed     = NEVER;
  uint64_t aw_first    = NEVER;
  uint64_t ar_first    = NEVER;

  // Fail-stop that must last
  bool     stop_kept = false;
  bool     stop_reported = false;
  std::array<AxiReq, 2> previous;

  void step(Harness &h) {
    log.step(h);
    uint64_t cycle = h.now() - 1;

    // Held beats
    for (int port = 0; port < 2; ++port) {
      HeldBeat &beat = held[size_t(port)];
      if (!beat.armed) continue;
      if (h.core_reset()) {
        beat.armed = false;
        continue;
      }
      const AxiReq &req = h.system_request(port);
      if (!req.w_valid || !(req.w == beat.w)) {
        h.fail("port " + std::to_string(port) + " W beat presented at fail-stop (WSTRB " + hex(beat.w.strb) +
               ", WDATA " + hex(beat.w.data) + ") " + (req.w_valid ? "changed to WSTRB " + hex(req.w.strb) +
               ", WDATA " + hex(req.w.data) : std::string("withdrawn")) + " before its handshake at cycle " +
               std::to_string(cycle));
        beat.armed = false;
        continue;
      }
      if (h.system_response(port).w_ready) {
        beat.taken = true;
        beat.armed = false;
      }
    }

    // First requests after the reset
    if (after_reset) {
      const CoreIn  &in  = h.core_in(0);
      const CoreOut &out = h.core_driven(0);
      if (resumed == NEVER && in.rst_n && in.resume) resumed = cycle;
      if (aw_first == NEVER && in.rst_n && out.aw_valid) aw_first = cycle;
      if (ar_first == NEVER && in.rst_n && out.ar_valid) ar_first = cycle;
    }

    // Fail-stop kept
    if (stop_kept && !stop_reported) {
      std::string lost;
      if (!h.failstop()) lost += " fail-stop ended,";
      if (!h.nmi()) lost += " o_nmi low,";
      if (h.fence_open()) lost += " fence open,";
      for (int c = 0; c < h.core_count(); ++c)
        if (h.core_in(c).rst_n) lost += " core " + std::to_string(c) + " out of reset,";
      for (int port = 0; port < 2; ++port) {
        const AxiReq &req    = h.system_request(port);
        const AxiReq &before = previous[size_t(port)];
        if (req.aw_valid && !before.aw_valid) lost += " AWVALID rose on port " + std::to_string(port) + ",";
        if (req.ar_valid && !before.ar_valid) lost += " ARVALID rose on port " + std::to_string(port) + ",";
      }
      if (!lost.empty()) {
        lost.pop_back();
        h.fail("cycle " + std::to_string(cycle) + " in fail-stop:" + lost);
        stop_reported = true;
      }
    }
    previous = {h.system_request(0), h.system_request(1)};
  }
};

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
void configure(Harness &h, bool ni_device) {
  h.apb_write(reg::EPOCH_TIMER, QUIET_TIMER);
  h.apb_write(reg::SELFTEST_PERIOD, QUIET_PERIOD);
  if (ni_device) {
    h.apb_write(reg::REGION_BASE, uint32_t(NIDEV_BASE >> 12));
    h.apb_write(reg::REGION_LIMIT, uint32_t((NIDEV_BASE + NIDEV_SIZE - 1) >> 12));
    h.apb_write(reg::REGION_EN, 1);
  }
}

bool started(Harness &h) {
  return h.run_until([&] {
    if (!h.fence_open()) return false;
    for (int c = 0; c < h.core_count(); ++c)
      if (h.core(c).pc() == 0) return false;
    return true;
  }, 4000, "start-up with the fence open");
}

bool cores_in_reset(const Harness &h) {
  for (int c = 0; c < h.core_count(); ++c)
    if (!h.core(c).in_reset()) return false;
  return true;
}

bool enter_split(Harness &h) {
  h.expect_split_entry();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  if (!h.run_until([&] { return h.apb_read(reg::STATUS, false).data & reg::STATUS_MODE; }, 4000, "split mode"))
    return false;
  h.set_split(true);
  return h.run_until([&] {
    for (int c = 0; c < 2; ++c)
      if (h.core(c).in_reset() || h.core(c).halted()) return false;
    return true;
  }, 2000, "both cores running in split mode");
}

bool close_epoch(Harness &h) {
  uint64_t before = h.commits();
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_CLOSE_REQ);
  return h.run_until([&] { return h.commits() > before; }, 3000, "the closing commit");
}

bool drain(Harness &h) {
  return h.run_until([&] { return h.release().unreleased() == 0 && h.system_port(0).idle(); }, 3000,
                     "the release drain");
}

void check_memory(Harness &h, const std::string &where, const MemoryImage &got, const MemoryImage &expected) {
  auto differences = got.differences(expected);
  if (!differences.empty())
    h.fail(where + " memory at " + hex(differences[0]) + " is " + hex(got.read(differences[0])) + ", expected " +
           hex(expected.read(differences[0])));
}

void script_errors(Harness &h) {
  for (int c = 0; c < h.core_count(); ++c)
    for (const auto &e : engine(h, c).errors) h.fail("core " + std::to_string(c) + " script: " + e);
}

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

// Arms the beat that each port presents and injects a fail-stop source. The
// presented beat must be the first beat of the first burst, because WREADY
// was held low from the start.
bool raise_failstop(Harness &h, Watch &watch, const std::vector<int> &ports, const AxiW &first_beat) {
  for (int port : ports) {
    const AxiReq &req = h.system_request(port);
    if (!req.w_valid) {
      h.fail("port " + std::to_string(port) + " presents no W beat when fail-stop is raised");
      return false;
    }
    if (!(req.w == first_beat))
      h.fail("port " + std::to_string(port) + " presents WSTRB " + hex(req.w.strb) + " WDATA " + hex(req.w.data) +
             ", expected the first beat WSTRB " + hex(first_beat.strb) + " WDATA " + hex(first_beat.data));
    watch.held[size_t(port)] = {true, false, req.w};
  }
  h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_SELFTEST);
  return h.run_until([&] { return h.failstop(); }, 200, "fail-stop") &&
         h.run_until([&] { return cores_in_reset(h); }, 200, "every core held in reset by fail-stop");
}

// The cores stay in reset from fail-stop to the start-up after the block
// reset, and their engines start again from the first item in every reset
// cycle, so the items of the part after the reset are put in place here.
void swap_script(Harness &h, Script &running, const Script &next) {
  if (!cores_in_reset(h)) h.fail("script replaced while a core runs");
  running.bus->items = next.bus->items;
}

// Lets port 0 take W beats, counted from the log position given, until it
// has taken the given number of bursts (or of beats), then holds WREADY low
bool pass_port0(Harness &h, Watch &watch, size_t from, int count, bool bursts) {
  auto taken = [&] {
    int total = 0;
    for (size_t n = from; n < watch.log.beats[0].size(); ++n) total += bursts ? watch.log.beats[0][n].w.last : 1;
    return total;
  };
  h.system_port(0).hold_w_ready(false);
  bool ok = h.run_until([&] { return taken() >= count; }, 600,
                        std::to_string(count) + (bursts ? " bursts" : " beats") + " through port 0");
  h.system_port(0).hold_w_ready(true);
  return ok;
}

// Beats that left a port in fail-stop: the presented one as it was, and every
// later one with zero strobes
void check_stop_beats(Harness &h, const Watch &watch, int port, size_t from, size_t to) {
  const auto &beats = watch.log.beats[size_t(port)];
  const HeldBeat &held = watch.held[size_t(port)];
  size_t n = from;
  if (held.taken && n < to) {
    if (!(beats[n].w == held.w))
      h.fail("port " + std::to_string(port) + " first beat in fail-stop left with WSTRB " + hex(beats[n].w.strb) +
             ", presented with WSTRB " + hex(held.w.strb));
    n++;
  }
  for (; n < to; ++n)
    if (beats[n].w.strb) {
      h.fail("port " + std::to_string(port) + " W beat at cycle " + std::to_string(beats[n].cycle) +
             " in fail-stop has WSTRB " + hex(beats[n].w.strb));
      break;
    }
}

// Core-domain reset with the system ports as they stand. Every valid and
// ready that the block drives must be low from the first cycle of the reset.
void block_reset(Harness &h, Watch &watch, bool ni_device) {
  h.set_core_reset(true);
  h.cycle();
  for (int port = 0; port < 2; ++port) {
    const AxiReq &req  = h.system_request(port);
    std::string driven = std::string(req.aw_valid ? " AWVALID" : "") + (req.w_valid ? " WVALID" : "") +
                         (req.ar_valid ? " ARVALID" : "") + (req.b_ready ? " BREADY" : "") +
                         (req.r_ready ? " RREADY" : "");
    if (!driven.empty())
      h.fail("system port " + std::to_string(port) + " keeps" + driven + " in the first cycle of the reset");
  }
  for (int c = 0; c < h.core_count(); ++c) {
    const CoreIn &in   = h.core_in(c);
    std::string driven = std::string(in.aw_ready ? " AWREADY" : "") + (in.w_ready ? " WREADY" : "") +
                         (in.b_valid ? " BVALID" : "") + (in.ar_ready ? " ARREADY" : "") +
                         (in.r_valid ? " RVALID" : "") + (in.rst_n ? " reset release" : "");
    if (!driven.empty())
      h.fail("core " + std::to_string(c) + " keeps" + driven + " in the first cycle of the reset");
  }

  // Interconnect flushed by the harness in every reset cycle
  for (int port = 0; port < 2; ++port) h.system_port(port).hold_w_ready(false);
  h.run(RESET_CYCLES - 1);

  h.set_core_reset(false);
  h.regs().reset();
  h.set_split(false);
  h.release().reset();
  h.clear_checkpoint();
  watch.after_reset = true;
  if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
  configure(h, ni_device);
}

// ----------------------------------------------------------------------------
// First accesses after the block reset
// ----------------------------------------------------------------------------
// The write and the read are presented in core 0's first running cycle after
// the start-up. Both must leave port 0 as the cores gave them, the read must
// return the memory as fail-stop left it, and the write must reach memory.
bool first_access(Harness &h, Watch &watch, const Script &script, int write, int read, MemoryImage &port0) {
  PortLog::Mark mark = watch.log.mark();
  if (!started(h)) return false;
  uint32_t status = h.apb_read(reg::STATUS, false).data;
  if (status & (reg::STATUS_MODE | reg::STATUS_FAILSTOP))
    h.fail("STATUS " + hex(status) + " after the block reset, expected lock mode without fail-stop");
  if (h.nmi()) h.fail("o_nmi high after the block reset");

  int cores = h.core_count();
  bool done = h.run_until([&] {
    for (int c = 0; c < cores; ++c) {
      const ItemRecord *w = record(h, c, write);
      const ItemRecord *r = record(h, c, read);
      if (!w || !r || w->response == NEVER || r->local_last == NEVER) return false;
    }
    return true;
  }, 2000, "the B of the first write and the data of the first read at every core");
  if (!done) return false;

  std::printf("resume at cycle %llu, AW presented at %llu, AR at %llu\n", (unsigned long long)watch.resumed,
              (unsigned long long)watch.aw_first, (unsigned long long)watch.ar_first);
  if (watch.resumed == NEVER || watch.aw_first != watch.resumed + 1 || watch.ar_first != watch.resumed + 1)
    h.fail("the first write and read were not presented in the cycle after the resume, the case is not set up");

  // Responses at the cores
  const AxiAx &read_ax = script.item(read).ax;
  for (int c = 0; c < cores; ++c) {
    const ItemRecord *w = record(h, c, write);
    const ItemRecord *r = record(h, c, read);
    if (w->b_resp != RESP_OKAY)
      h.fail("core " + std::to_string(c) + " first write answered " + std::to_string(w->b_resp));
    for (size_t n = 0; n < r->r.size(); ++n) {
      uint64_t want = port0.read(beat_address(read_ax, int(n)) & ~7ull);
      if (r->r[n].data != want || r->r[n].resp != RESP_OKAY) {
        h.fail("core " + std::to_string(c) + " first read beat " + std::to_string(n) + " gave " +
               hex(r->r[n].data) + " resp " + std::to_string(r->r[n].resp) + ", expected " + hex(want));
        break;
      }
    }
  }

  // Release of the write
  if (!close_epoch(h) || !drain(h)) return false;
  h.run(20);
  h.release().final_check();

  const ScriptItem &item = script.item(write);
  const auto &writes     = watch.log.writes[0];
  const auto &beats      = watch.log.beats[0];
  const auto &reads      = watch.log.reads[0];
  size_t aw_count   = writes.size() - mark.writes[0];
  size_t beat_count = beats.size() - mark.beats[0];
  if (aw_count != 1 || beat_count != size_t(item.ax.len) + 1) {
    h.fail("port 0 carried " + std::to_string(aw_count) + " AW and " + std::to_string(beat_count) +
           " W beats after the reset, expected 1 and " + std::to_string(item.ax.len + 1));
  } else {
    const AxiAx &aw = writes[mark.writes[0]].ax;
    if (aw.addr != item.ax.addr || aw.len != item.ax.len || aw.id != item.ax.id || aw.size != item.ax.size ||
        aw.burst != item.ax.burst)
      h.fail("first write left port 0 as " + to_string(aw) + ", the cores gave " + to_string(item.ax));
    for (size_t n = 0; n < beat_count; ++n) {
      const AxiW &got  = beats[mark.beats[0] + n].w;
      const AxiW &want = item.beats[n];
      if (!(got == want)) {
        h.fail("first write beat " + std::to_string(n) + " left with WSTRB " + hex(got.strb) + " WDATA " +
               hex(got.data) + " WLAST " + std::to_string(got.last) + ", the cores gave WSTRB " + hex(want.strb) +
               " WDATA " + hex(want.data));
        break;
      }
    }
  }
  size_t ar_count = reads.size() - mark.reads[0];
  if (ar_count != 1) {
    h.fail("port 0 carried " + std::to_string(ar_count) + " AR after the reset, expected 1");
  } else {
    const AxiAx &ar = reads[mark.reads[0]].ax;
    if (ar.addr != read_ax.addr || ar.len != read_ax.len || ar.size != read_ax.size || ar.burst != read_ax.burst)
      h.fail("first read left port 0 as " + to_string(ar) + ", the cores gave " + to_string(read_ax));
  }

  apply_write(port0, item);
  check_memory(h, "after the first write, port 0", h.space().memory, port0);
  return true;
}

// ============================================================================
// Block reset after fail-stop in split mode
// ============================================================================
// Both ports carry bursts with WREADY held low when fail-stop is raised.
// Port 0 then lets two bursts through and holds its beat again, and port 1
// still presents its first beat when the core-domain reset is applied. After
// the reset the block must run in lock mode, and once split mode is entered
// again a burst on each port must keep its own strobes.
void test_failstop_reset_split(const Options &o, int argc, char **argv, Failures &failures) {
  Random rng(o.seed * 6151 + 7);
  Script script, later;
  std::vector<int> bursts;
  for (int k = 0; k < SPLIT_BURSTS; ++k) {
    AxiAx ax = burst(SPLIT_PAGE + uint64_t(k) * 0x100, 15, uint8_t(1 + k));
    bursts.push_back(script.write(ax, sparse_beats(ax, rng), HELD));
  }
  AxiAx first_ax  = burst(FIRST_PAGE, 3, 9);
  AxiAx again_ax  = burst(AGAIN_PAGE, 7, 11);
  int first_write = later.write(first_ax, sparse_beats(first_ax, rng));
  int first_read  = later.read(burst(SPLIT_PAGE, 1, 10));
  int again       = later.write(again_ax, sparse_beats(again_ax, rng), HELD);
  const ScriptItem lead = script.item(bursts[0]);

  Harness h(o, script_program(o, script.bus), port_system(o), argc, argv);
  Watch watch;
  h.system_port(0).hold_w_ready(true);
  h.system_port(1).hold_w_ready(true);
  power_up(h, [&] { configure(h, false); });
  h.set_observer([&] { watch.step(h); });
  MemoryImage port0(o.seed | 1), port1(o.seed | 1);

  // Split traffic held at both ports
  bool ok = started(h) && enter_split(h);
  if (ok) {
    for (int b : bursts) script.release(b);
    ok = h.run_until([&] { return h.system_request(0).w_valid && h.system_request(1).w_valid; }, 2000,
                     "a W beat on both system ports");
    h.run(40);
  }
  PortLog::Mark stop;
  if (ok) {
    stop = watch.log.mark();
    ok   = raise_failstop(h, watch, {0, 1}, lead.beats[0]);
  }
  if (ok) {
    std::printf("fail-stop at cycle %llu with %zu and %zu AW accepted on ports 0 and 1\n",
                (unsigned long long)h.now(), watch.log.writes[0].size(), watch.log.writes[1].size());
    swap_script(h, script, later);
    ok = pass_port0(h, watch, stop.beats[0], SPLIT_DRAINED, true);
  }

  // Port 1 still on its first beat
  if (ok) {
    h.run(4);
    if (!h.system_request(1).w_valid) {
      h.fail("port 1 presents no W beat before the reset, the case is not set up");
      ok = false;
    }
  }
  if (ok) {
    PortLog::Mark now = watch.log.mark();
    std::printf("reset at cycle %llu: port 0 drained %zu beats and %s, port 1 presents its first beat\n",
                (unsigned long long)h.now(), now.beats[0] - stop.beats[0],
                h.system_request(0).w_valid ? "presents another" : "presents none");
    for (int port = 0; port < 2; ++port)
      check_stop_beats(h, watch, port, stop.beats[size_t(port)], now.beats[size_t(port)]);
    if (watch.held[1].taken) h.fail("port 1 took its held beat with WREADY low");
    apply_beat(port0, lead, 0);
    check_memory(h, "before the reset, port 0", h.space().memory, port0);
    check_memory(h, "before the reset, port 1", h.split_space().memory, port1);
    block_reset(h, watch, false);
    ok = first_access(h, watch, script, first_write, first_read, port0);
  }

  // Split mode again, one burst on each port
  if (ok) ok = enter_split(h);
  if (ok) {
    PortLog::Mark entered = watch.log.mark();
    MemoryImage copy      = port0;
    script.release(again);
    ok = h.run_until([&] {
      for (int c = 0; c < 2; ++c) {
        const ItemRecord *r = record(h, c, again);
        if (!r || r->response == NEVER) return false;
      }
      return true;
    }, 2000, "the B of the split-mode write on both cores");
    if (ok) {
      h.run(20);
      const ScriptItem &item = script.item(again);
      for (int port = 0; port < 2; ++port) {
        std::string where  = "split mode after the reset, port " + std::to_string(port);
        const auto &writes = watch.log.writes[size_t(port)];
        const auto &beats  = watch.log.beats[size_t(port)];
        size_t aw_count    = writes.size() - entered.writes[size_t(port)];
        size_t beat_count  = beats.size() - entered.beats[size_t(port)];
        if (aw_count != 1 || beat_count != size_t(item.ax.len) + 1) {
          h.fail(where + " carried " + std::to_string(aw_count) + " AW and " + std::to_string(beat_count) +
                 " W beats, expected 1 and " + std::to_string(item.ax.len + 1));
          continue;
        }
        if (writes[entered.writes[size_t(port)]].ax != item.ax)
          h.fail(where + " AW " + to_string(writes[entered.writes[size_t(port)]].ax) + ", the core gave " +
                 to_string(item.ax));
        for (size_t n = 0; n < beat_count; ++n) {
          const AxiW &got = beats[entered.beats[size_t(port)] + n].w;
          if (!(got == item.beats[n])) {
            h.fail(where + " beat " + std::to_string(n) + " left with WSTRB " + hex(got.strb) + " WDATA " +
                   hex(got.data) + ", the core gave WSTRB " + hex(item.beats[n].strb) + " WDATA " +
                   hex(item.beats[n].data));
            break;
          }
        }
      }
      apply_write(port0, item);
      apply_write(copy, item);
      check_memory(h, "split mode after the reset, port 0", h.space().memory, port0);
      check_memory(h, "split mode after the reset, port 1", h.split_space().memory, copy);
      if (h.failstop()) h.fail("fail-stop after the block reset");
      if (uint64_t status = h.fault_status()) h.fail("fault status " + hex(status) + " after the block reset");
    }
  }
  std::printf("ended at cycle %llu\n", (unsigned long long)h.now());
  h.set_observer({});
  script_errors(h);
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Block reset after fail-stop in lock mode
// ============================================================================
// Two buffered bursts are released by the close that a non-idempotent write
// starts, with WREADY held low on port 0. The block holds the
// non-idempotent AW at the core while the released bursts wait, and so
// fail-stop finds both. One burst is let through, and the reset is applied
// while the port presents the next beat. With --filter ni the released
// bursts leave first, and fail-stop finds the non-idempotent write itself
// waiting for WREADY. Two of its beats are let through before the reset.
struct LockTraffic {
  int first  = -1;
  int second = -1;
  int ni     = -1;
};

LockTraffic lock_script(Script &script, Random &rng) {
  LockTraffic t;
  AxiAx first  = burst(STOP_PAGE, 15, 4);
  AxiAx second = burst(STOP_PAGE + 0x100, 15, 4);
  AxiAx ni     = burst(NI_WORD, 3, 6);
  t.first  = script.write(first, sparse_beats(first, rng));
  t.second = script.write(second, sparse_beats(second, rng));
  t.ni     = script.write(ni, sparse_beats(ni, rng), 2, t.second, Anchor::RESPONSE);
  return t;
}

// Released bursts waiting for WREADY and the non-idempotent AW at core 0
bool released_traffic(Harness &h, const LockTraffic &t) {
  bool ok = h.run_until([&] {
    for (int c = 0; c < h.core_count(); ++c) {
      const ItemRecord *r = record(h, c, t.second);
      if (!r || r->response == NEVER) return false;
    }
    const CoreOut &out = h.core_driven(0);
    return h.system_request(0).w_valid && out.aw_valid && out.aw.addr == NI_WORD;
  }, 4000, "released bursts at port 0 and the non-idempotent AW at core 0");
  h.run(40);
  return ok;
}

// The non-idempotent write alone waiting for WREADY
bool ni_traffic(Harness &h, Watch &watch, const LockTraffic &t) {
  bool ok = h.run_until([&] { return h.system_request(0).w_valid; }, 4000, "released bursts at port 0") &&
            pass_port0(h, watch, 0, 2, true);
  ok = ok && h.run_until([&] {
    for (int c = 0; c < h.core_count(); ++c) {
      const ItemRecord *r = record(h, c, t.ni);
      if (!r || r->last_w == NEVER) return false;
    }
    return h.system_request(0).w_valid;
  }, 2000, "the non-idempotent write at port 0");
  h.run(40);
  return ok;
}

void check_ni_log(Harness &h, const std::vector<NiAccess> &expected) {
  std::vector<NiAccess> writes;
  for (const auto &access : h.space().ni_log)
    if (access.write) writes.push_back(access);
  bool same = writes.size() == expected.size();
  for (size_t n = 0; same && n < writes.size(); ++n)
    same = writes[n].addr == expected[n].addr && writes[n].data == expected[n].data;
  if (same) return;
  std::string seen;
  for (const auto &access : writes) seen += " " + hex(access.addr) + ":" + hex(access.data);
  h.fail("non-idempotent device took " + std::to_string(writes.size()) + " write beats (" +
         (seen.empty() ? std::string(" none") : seen) + " ), expected " + std::to_string(expected.size()));
}

void test_failstop_reset_lock(const Options &o, int argc, char **argv, Failures &failures) {
  bool ni = o.filter == "ni";
  Random rng(o.seed * 7187 + 3);
  Script script, later;
  LockTraffic traffic = lock_script(script, rng);
  AxiAx first_ax      = burst(FIRST_PAGE, 3, 9);
  int first_write     = later.write(first_ax, sparse_beats(first_ax, rng));
  int first_read      = later.read(burst(STOP_PAGE, 1, 10));
  const ScriptItem lead   = script.item(ni ? traffic.ni : traffic.first);
  const ScriptItem first  = script.item(traffic.first);
  const ScriptItem second = script.item(traffic.second);

  Harness h(o, script_program(o, script.bus), port_system(o), argc, argv);
  Watch watch;
  h.system_port(0).hold_w_ready(true);
  power_up(h, [&] { configure(h, true); });
  h.set_observer([&] { watch.step(h); });
  MemoryImage port0(o.seed | 1);

  bool ok = started(h) && (ni ? ni_traffic(h, watch, traffic) : released_traffic(h, traffic));
  PortLog::Mark stop;
  if (ok) {
    stop = watch.log.mark();
    ok   = raise_failstop(h, watch, {0}, lead.beats[0]);
  }
  if (ok) {
    std::printf("fail-stop at cycle %llu with %zu AW accepted on port 0\n", (unsigned long long)h.now(),
                stop.writes[0]);
    swap_script(h, script, later);
    ok = ni ? pass_port0(h, watch, stop.beats[0], 2, false) : pass_port0(h, watch, stop.beats[0], 1, true);
  }
  if (ok) ok = h.run_until([&] { return h.system_request(0).w_valid; }, 40, "a W beat on port 0 for the reset");
  if (ok) {
    PortLog::Mark now = watch.log.mark();
    std::printf("reset at cycle %llu after %zu beats drained in fail-stop\n", (unsigned long long)h.now(),
                now.beats[0] - stop.beats[0]);
    check_stop_beats(h, watch, 0, stop.beats[0], now.beats[0]);
    if (ni) {
      const AxiW &beat = lead.beats[0];
      check_ni_log(h, {{true, NI_WORD, beat.data & strobe_mask(beat.strb)}, {true, NI_WORD + 8, 0}});
      apply_write(port0, first);
      apply_write(port0, second);
    } else {
      check_ni_log(h, {});
      apply_beat(port0, lead, 0);
    }
    check_memory(h, "before the reset, port 0", h.space().memory, port0);
    block_reset(h, watch, false);
    ok = first_access(h, watch, script, first_write, first_read, port0);
  }
  if (ok) {
    if (h.failstop()) h.fail("fail-stop after the block reset");
    if (uint64_t status = h.fault_status()) h.fail("fault status " + hex(status) + " after the block reset");
  }
  std::printf("ended at cycle %llu\n", (unsigned long long)h.now());
  h.set_observer({});
  script_errors(h);
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// Reference-domain reset during fail-stop
// ============================================================================
// A reset of the reference domain alone raises REF_RST and nothing else, and
// the fail-stop stays: fence closed, o_nmi high, cores in reset, no address
// valid rising, and the held bursts still drain with zero strobes once
// WREADY rises. Only the core-domain reset that follows ends it. The traffic
// is that of the lock-mode case, or of the split-mode case with --filter split.
void test_failstop_ref_reset(const Options &o, int argc, char **argv, Failures &failures) {
  bool split = o.filter == "split";
  Random rng(o.seed * 5003 + 11);
  Script script, later;
  std::vector<int> bursts;
  LockTraffic traffic;
  if (split) {
    for (int k = 0; k < 2; ++k) {
      AxiAx ax = burst(SPLIT_PAGE + uint64_t(k) * 0x100, 15, uint8_t(1 + k));
      bursts.push_back(script.write(ax, sparse_beats(ax, rng), HELD));
    }
  } else {
    traffic = lock_script(script, rng);
  }
  AxiAx first_ax  = burst(FIRST_PAGE, 3, 9);
  int first_write = later.write(first_ax, sparse_beats(first_ax, rng));
  int first_read  = later.read(burst(split ? SPLIT_PAGE : STOP_PAGE, 1, 10));
  std::vector<int> ports = split ? std::vector<int>{0, 1} : std::vector<int>{0};
  const ScriptItem lead  = script.item(split ? bursts[0] : traffic.first);

  Harness h(o, script_program(o, script.bus), port_system(o), argc, argv);
  Watch watch;
  for (int port : ports) h.system_port(port).hold_w_ready(true);
  // The region is set before the script's first write, and the reference
  // register once the core domain sees the reference reset end.
  power_up(h, [&] {
    configure(h, !split);
    h.run(100);
    h.apb_write(reg::WDT_WINDOW_MAX, WDT_MAX_VALUE);
  });
  h.set_observer([&] { watch.step(h); });

  bool ok = started(h);
  if (ok && split) {
    ok = enter_split(h);
    if (ok) {
      for (int b : bursts) script.release(b);
      ok = h.run_until([&] { return h.system_request(0).w_valid && h.system_request(1).w_valid; }, 2000,
                       "a W beat on both system ports");
      h.run(40);
    }
  } else if (ok) {
    ok = released_traffic(h, traffic);
  }
  PortLog::Mark stop;
  if (ok) {
    stop = watch.log.mark();
    ok   = raise_failstop(h, watch, ports, lead.beats[0]);
  }
  if (ok) {
    swap_script(h, script, later);
    h.run(20);
    uint64_t status_before = h.fault_status();
    if (!(h.apb_read(reg::STATUS, false).data & reg::STATUS_FAILSTOP)) h.fail("STATUS.FAILSTOP clear in fail-stop");
    watch.stop_kept = true;

    // Reference domain alone
    uint64_t from = h.ref_cycles();
    h.set_ref_reset(true);
    h.regs().ref_in_reset = true;
    while (h.ref_cycles() < from + REF_RESET_READ) h.cycle();
    h.apb_read(reg::WDT_WINDOW_MAX);
    while (h.ref_cycles() < from + REF_RESET_CYCLES) h.cycle();
    h.set_ref_reset(false);
    h.run(200);
    h.regs().ref_in_reset = false;
    h.apb_read(reg::WDT_WINDOW_MAX);

    uint64_t status = h.fault_status();
    uint64_t want   = status_before | 1ull << SRC_REF_RST;
    std::printf("fault status %s before the reference reset, %s after\n", hex(status_before).c_str(),
                hex(status).c_str());
    if (status != want) h.fail("fault status " + hex(status) + " after the reference reset, expected " + hex(want));
    if (!h.irq()) h.fail("o_irq low with REF_RST set");
    if (!(h.apb_read(reg::STATUS, false).data & reg::STATUS_FAILSTOP))
      h.fail("STATUS.FAILSTOP cleared by a reference-domain reset");
    if (h.pins_toggling(16)) h.fail("fail-safe pins toggle after a reference-domain reset in fail-stop");

    // Held bursts still drain as fail-stop gives
    for (int port : ports) h.system_port(port).hold_w_ready(false);
    h.run(300);
    PortLog::Mark now = watch.log.mark();
    MemoryImage port0(o.seed | 1), port1(o.seed | 1);
    apply_beat(port0, lead, 0);
    apply_beat(port1, lead, 0);
    for (int port : ports) {
      check_stop_beats(h, watch, port, stop.beats[size_t(port)], now.beats[size_t(port)]);
      if (!watch.held[size_t(port)].taken) h.fail("port " + std::to_string(port) + " never took its held beat");
    }
    if (!split) check_ni_log(h, {});
    check_memory(h, "after the reference reset, port 0", h.space().memory, port0);
    if (split) check_memory(h, "after the reference reset, port 1", h.split_space().memory, port1);
    watch.stop_kept = false;

    // Core-domain reset ends it
    block_reset(h, watch, false);
    ok = first_access(h, watch, script, first_write, first_read, port0);
  }
  if (ok) {
    if (h.failstop()) h.fail("fail-stop after the core-domain reset");
    if (uint64_t status = h.fault_status()) h.fail("fault status " + hex(status) + " after the core-domain reset");
  }
  std::printf("ended at cycle %llu\n", (unsigned long long)h.now());
  h.set_observer({});
  script_errors(h);
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct FailstopResetRegistrar {
  FailstopResetRegistrar() {
    auto &r                   = test_registry();
    r["failstop_reset_split"] = test_failstop_reset_split;
    r["failstop_reset_lock"]  = test_failstop_reset_lock;
    r["failstop_ref_reset"]   = test_failstop_ref_reset;
  }
} failstop_reset_registrar;

}  // namespace
