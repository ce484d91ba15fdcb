// ============================================================================
// tests_ports_split.cpp  Split-mode fail-stop at the system ports
// ============================================================================

#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr uint64_t WRITE_PAGE    = MEM_BASE + 0x70000;
constexpr uint64_t READ_PAGE     = MEM_BASE + 0x71000;
constexpr uint32_t QUIET_TIMER   = 100000;
constexpr uint32_t QUIET_PERIOD  = 0xffff;
constexpr int      STOP_SOURCE   = 24;
constexpr uint64_t HELD_IN_STOP  = 20;
constexpr uint64_t STOP_DRAIN    = 300;
constexpr uint64_t PINS_SETTLE   = 8;
constexpr uint8_t  FULL_LEN      = 15;
constexpr int      WRITE_BURSTS  = 3;
constexpr int      READ_BURSTS   = 3;

// Core-local cycle of the first scripted access. The lock exit is over by
// then, so every access of the script is made in split mode.
constexpr uint32_t SPLIT_START   = 2000;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

std::string num(uint64_t value) { return std::to_string(value); }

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

struct Script {
  std::shared_ptr<BusScript> bus = std::make_shared<BusScript>();
  std::vector<const ScriptItem *> writes, reads;

  void add(const AxiAx &ax, bool write, Random &rng) {
    ScriptItem item;
    item.write = write;
    item.ax    = ax;
    item.delay = SPLIT_START;
    for (int n = 0; write && n <= ax.len; ++n) {
      AxiW w;
      w.data = rng.next();
      w.strb = 0xff;
      w.last = n == ax.len;
      item.beats.push_back(w);
    }
    bus->items.push_back(item);
  }
  // Pointers are taken once the list is complete.
  void seal() {
    for (const auto &item : bus->items) (item.write ? writes : reads).push_back(&item);
  }
};

SubordinateConfig port_system(const Options &o) {
  SubordinateConfig s;
  s.seed = o.seed;
  return s;
}

void set_reaction(Harness &h, int source, uint32_t reaction) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | reaction << shift);
}

// ----------------------------------------------------------------------------
// Split-mode rig
// ----------------------------------------------------------------------------
struct Sample {
  AxiReq req;
  AxiRsp rsp;
};

struct Handshake {
  uint64_t cycle;
  AxiAx    ax;
  AxiW     w;
};

class SplitRig {
 public:
  SplitRig(const Options &o, const Script &script, int argc, char **argv)
      : h(o, script_program(o, script.bus), port_system(o), argc, argv), port(o.source == 1 ? 1 : 0) {
    h.set_observer([this] { observe(); });
  }

  Harness h;
  int     port;
  uint64_t split_cycle  = NEVER;
  uint64_t stop         = NEVER;
  uint64_t first_access = NEVER;
  uint64_t pin_toggles  = 0;
  std::array<std::vector<Sample>, 2>    trace;
  std::array<std::vector<Handshake>, 2> aw, w, ar;
  std::array<size_t, 2> core_aw{0, 0}, core_w{0, 0}, core_ar{0, 0};
  std::function<void()> on_cycle;

  const Sample &sample(int p, uint64_t cycle) const { return trace[size_t(p)][size_t(cycle - first_cycle_)]; }
  const Sample &last(int p) const { return trace[size_t(p)].back(); }
  uint64_t last_cycle() const { return h.now() - 1; }

  // Power-up, lock exit and split mode
  bool enter_split() {
    power_up(h, [&] {
      h.apb_write(reg::EPOCH_TIMER, QUIET_TIMER);
      h.apb_write(reg::SELFTEST_PERIOD, QUIET_PERIOD);
      set_reaction(h, STOP_SOURCE, REACT_FAILSTOP);
    });
    if (!h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                     "start-up with the fence open"))
      return false;
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    if (!h.run_until([&] { return h.apb_read(reg::STATUS, false).data & reg::STATUS_MODE; }, 4000, "split mode"))
      return false;
    h.set_split(true);
    split_cycle = h.now();
    if (first_access != NEVER) {
      h.fail("script access at cycle " + num(first_access) + ", before split mode at cycle " + num(split_cycle));
      return false;
    }
    return true;
  }

  bool inject() {
    h.apb_write(reg::FCU_INJECT_LO, 1u << STOP_SOURCE);
    return h.run_until([&] { return stop != NEVER; }, 200, "fail-stop after the injection of source 24");
  }

  // Twenty cycles into fail-stop
  void run_into_stop() {
    if (h.now() < stop + HELD_IN_STOP) h.run(stop + HELD_IN_STOP - h.now());
  }

  // A valid that was presented without a handshake stays, with its payload.
  template <typename Get>
  void check_held(int p, uint64_t from, uint64_t until, const std::string &what, Get get) {
    for (uint64_t c = from; c <= until && c <= last_cycle(); ++c)
      if (!get(sample(p, c))) {
        h.fail(what + " on system port " + num(p) + " withdrawn or changed at cycle " + num(c));
        return;
      }
  }

  // Fail-stop at the block's outputs
  void check_stopped() {
    if (!h.nmi()) h.fail("o_nmi low in fail-stop");
    if (pin_toggles) h.fail("fail-safe pins toggled in " + num(pin_toggles) + " cycles of fail-stop");
    for (int c = 0; c < h.core_count(); ++c)
      if (h.core_in(c).rst_n) h.fail("core " + num(c) + " out of reset in fail-stop");
  }

  // No AW or AR valid rises from the first fail-stop cycle on.
  void check_no_rise(int p) {
    for (uint64_t c = stop; c <= last_cycle(); ++c) {
      const AxiReq &now = sample(p, c).req, &before = sample(p, c - 1).req;
      if (now.aw_valid && !before.aw_valid) {
        h.fail("AWVALID rose on system port " + num(p) + " at cycle " + num(c) + " in fail-stop (from cycle " +
               num(stop) + "), " + to_string(now.aw));
        return;
      }
      if (now.ar_valid && !before.ar_valid) {
        h.fail("ARVALID rose on system port " + num(p) + " at cycle " + num(c) + " in fail-stop (from cycle " +
               num(stop) + "), " + to_string(now.ar));
        return;
      }
    }
  }

  // Each accepted AW has exactly its beats with WLAST on the last, and the
  // port is idle at the end.
  void check_bursts(int p) {
    const auto &beats = w[size_t(p)];
    size_t beat       = 0;
    for (const auto &address : aw[size_t(p)]) {
      for (int n = 0; n <= address.ax.len; ++n, ++beat) {
        if (beat >= beats.size()) {
          h.fail("system port " + num(p) + ": burst " + to_string(address.ax) + " ended after " + num(n) + " of " +
                 num(address.ax.len + 1u) + " beats");
          return;
        }
        if (beats[beat].w.last != (n == address.ax.len)) {
          h.fail("system port " + num(p) + ": WLAST " + num(beats[beat].w.last) + " on beat " + num(n) + " of " +
                 to_string(address.ax) + " at cycle " + num(beats[beat].cycle));
          return;
        }
      }
    }
    if (beat != beats.size())
      h.fail("system port " + num(p) + " sent " + num(beats.size()) + " W beats, its accepted bursts have " +
             num(beat));
    const AxiReq &end = last(p).req;
    if (end.aw_valid || end.w_valid || end.ar_valid)
      h.fail("system port " + num(p) + " still presents a request " + num(STOP_DRAIN) +
             " cycles after the readies rose");
  }

  void check_other_port() {
    check_no_rise(1 - port);
    check_bursts(1 - port);
  }

  void check_script() {
    for (int c = 0; c < 2; ++c)
      for (const auto &e : h.core(c).script_engine()->errors) h.fail("core " + num(c) + " script: " + e);
  }

 private:
  uint64_t first_cycle_ = NEVER;

  void observe() {
    uint64_t cycle = h.now() - 1;
    if (first_cycle_ == NEVER) first_cycle_ = cycle;

    // System ports
    for (int p = 0; p < 2; ++p) {
      const AxiReq &req = h.system_request(p);
      const AxiRsp &rsp = h.system_response(p);
      trace[size_t(p)].push_back({req, rsp});
      if (req.aw_valid && rsp.aw_ready) aw[size_t(p)].push_back({cycle, req.aw, {}});
      if (req.w_valid && rsp.w_ready) w[size_t(p)].push_back({cycle, {}, req.w});
      if (req.ar_valid && rsp.ar_ready) ar[size_t(p)].push_back({cycle, req.ar, {}});
    }

    // Cores 0 and 1
    for (int c = 0; c < 2; ++c) {
      const CoreOut &out = h.core_driven(c);
      const CoreIn  &in  = h.core_in(c);
      if (!in.rst_n) continue;
      bool aw_taken = out.aw_valid && in.aw_ready;
      bool ar_taken = out.ar_valid && in.ar_ready;
      if ((aw_taken || ar_taken) && first_access == NEVER) first_access = cycle;
      core_aw[size_t(c)] += aw_taken;
      core_ar[size_t(c)] += ar_taken;
      core_w[size_t(c)] += out.w_valid && in.w_ready;
    }

    if (stop == NEVER && h.failstop()) stop = h.now();
    if (stop != NEVER && cycle > stop + PINS_SETTLE && h.pins_toggling(1)) pin_toggles++;
    if (on_cycle) on_cycle();
  }
};

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ============================================================================
// W beat held with the next beat behind it
// ============================================================================
// Core --source writes three 16-beat bursts in split mode. Its system port
// holds WREADY low once beat k of burst b is presented, the port takes beat
// k + 1 behind it and the core's WREADY falls. Fail-stop starts, and WREADY
// rises twenty cycles later. Beat k must leave unchanged and every later beat
// with zero strobes, each burst with WLAST at its length.
void test_split_failstop_w(const Options &o, int argc, char **argv, Failures &failures) {
  Random rng(o.seed * 6151 + 17);
  Script script;
  for (int n = 0; n < WRITE_BURSTS; ++n)
    script.add(burst(WRITE_PAGE + uint64_t(n) * 0x100, FULL_LEN, uint8_t(n + 1)), true, rng);
  script.seal();

  Random   pick(o.seed);
  int      held_burst = int(pick.below(2));
  int      held_beat  = 1 + int(pick.below(FULL_LEN - 1u));
  uint64_t settle     = pick.below(12);
  size_t   held_index = size_t(held_burst) * (FULL_LEN + 1u) + size_t(held_beat);
  const AxiW &want    = script.writes[size_t(held_burst)]->beats[size_t(held_beat)];

  SplitRig rig(o, script, argc, argv);
  Harness &h = rig.h;
  int port   = rig.port;
  uint64_t held_at = NEVER;
  rig.on_cycle = [&] {
    if (held_at == NEVER && rig.w[size_t(port)].size() == held_index) {
      h.system_port(port).hold_w_ready(true);
      held_at = h.now();
    }
  };

  // Beat k presented, beat k + 1 taken behind it
  bool ok = rig.enter_split() &&
            h.run_until([&] { return held_at != NEVER; }, SPLIT_START + 2000, "the beats ahead of the held one") &&
            h.run_until(
                [&] {
                  return rig.last(port).req.w_valid && rig.core_w[size_t(port)] >= held_index + 2 &&
                         h.core_driven(port).w_valid && !h.core_in(port).w_ready;
                },
                200, "core " + num(port) + "'s WREADY low behind the held beat");
  uint64_t injected = NEVER;
  size_t   behind   = 0;
  if (ok) {
    const AxiW &presented = rig.last(port).req.w;
    if (!(presented == want))
      h.fail("system port " + num(port) + " presents WDATA " + hex(presented.data) + " WSTRB " +
             hex(presented.strb) + ", expected beat " + num(held_beat) + " of burst " + num(held_burst) + " (" +
             hex(want.data) + ")");
    h.run(settle);
    behind   = rig.core_w[size_t(port)] - held_index - 1;
    injected = h.now();
    ok       = rig.inject();
  }
  if (ok) {
    rig.run_into_stop();
    h.system_port(port).hold_w_ready(false);
    h.run(STOP_DRAIN);

    // Beats ahead of the held one, as the script wrote them
    const auto &beats = rig.w[size_t(port)];
    for (size_t n = 0; n < held_index && n < beats.size(); ++n) {
      const AxiW &sent = script.writes[n / (FULL_LEN + 1u)]->beats[n % (FULL_LEN + 1u)];
      if (!(beats[n].w == sent) || beats[n].cycle >= rig.stop) {
        h.fail("beat " + num(n % (FULL_LEN + 1u)) + " of burst " + num(n / (FULL_LEN + 1u)) + " left at cycle " +
               num(beats[n].cycle) + " with WDATA " + hex(beats[n].w.data) + " WSTRB " + hex(beats[n].w.strb) +
               ", expected " + hex(sent.data) + " before fail-stop");
        break;
      }
    }

    // Held beat unchanged, every later one with zero strobes
    rig.check_held(port, injected, rig.stop + HELD_IN_STOP, "held W beat",
                   [&](const Sample &s) { return s.req.w_valid && s.req.w == want; });
    if (beats.size() <= held_index) {
      h.fail("held W beat never took its handshake");
    } else {
      const Handshake &first = beats[held_index];
      if (!(first.w == want))
        h.fail("held beat left with WDATA " + hex(first.w.data) + " WSTRB " + hex(first.w.strb) + ", presented with " +
               hex(want.data) + " WSTRB " + hex(want.strb));
      if (first.cycle < rig.stop + HELD_IN_STOP)
        h.fail("held beat took a handshake at cycle " + num(first.cycle) + " while WREADY was low");
      for (size_t n = held_index + 1; n < beats.size(); ++n)
        if (beats[n].w.strb) {
          h.fail("beat " + num(n % (FULL_LEN + 1u)) + " of burst " + num(n / (FULL_LEN + 1u)) + " left at cycle " +
                 num(beats[n].cycle) + " in fail-stop with WSTRB " + hex(beats[n].w.strb) + ", expected 0");
          break;
        }
    }
    rig.check_no_rise(port);
    rig.check_bursts(port);
    rig.check_other_port();
    rig.check_stopped();
    std::printf("port %d: beat %d of burst %d held at cycle %llu, %zu beats taken behind it, injection at %llu, "
                "fail-stop at %llu, %zu beats after it, %zu bursts\n",
                port, held_beat, held_burst, (unsigned long long)held_at, behind, (unsigned long long)injected,
                (unsigned long long)rig.stop, beats.size() > held_index ? beats.size() - held_index - 1 : 0,
                rig.aw[size_t(port)].size());
  }
  rig.check_script();
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// AR presented with a second one behind it
// ============================================================================
// Core --source makes three reads in split mode against a held ARREADY. The
// port presents the first and takes the second, and the third waits in the
// core. After fail-stop ARREADY rises, and only the presented AR may leave.
void test_split_failstop_ar(const Options &o, int argc, char **argv, Failures &failures) {
  Random rng(o.seed * 7411 + 3);
  Script script;
  for (int n = 0; n < READ_BURSTS; ++n)
    script.add(burst(READ_PAGE + uint64_t(n) * 0x100, uint8_t(rng.below(4)), uint8_t(n + 4)), false, rng);
  script.seal();
  uint64_t settle    = rng.below(12);
  const AxiAx &first = script.reads[0]->ax;

  SplitRig rig(o, script, argc, argv);
  Harness &h = rig.h;
  int port   = rig.port;

  bool ok = rig.enter_split();
  if (ok) {
    h.system_port(port).hold_ar_ready(true);
    ok = h.run_until(
        [&] {
          return rig.last(port).req.ar_valid && rig.core_ar[size_t(port)] >= 2 && h.core_driven(port).ar_valid &&
                 !h.core_in(port).ar_ready;
        },
        SPLIT_START + 2000, "core " + num(port) + "'s ARREADY low behind two taken reads");
  }
  uint64_t injected = NEVER;
  size_t   taken    = 0;
  if (ok) {
    const AxiAx &presented = rig.last(port).req.ar;
    if (presented != first)
      h.fail("system port " + num(port) + " presents " + to_string(presented) + ", expected " + to_string(first));
    h.run(settle);
    taken    = rig.core_ar[size_t(port)];
    injected = h.now();
    ok       = rig.inject();
  }
  if (ok) {
    rig.run_into_stop();
    h.system_port(port).hold_ar_ready(false);
    h.run(STOP_DRAIN);

    // Exactly the presented AR, and nothing after it
    rig.check_held(port, injected, rig.stop + HELD_IN_STOP, "presented AR",
                   [&](const Sample &s) { return s.req.ar_valid && s.req.ar == first; });
    const auto &reads = rig.ar[size_t(port)];
    if (reads.empty()) {
      h.fail("presented AR never took its handshake");
    } else {
      if (reads[0].ax != first || reads[0].cycle < rig.stop + HELD_IN_STOP)
        h.fail("first AR handshake at cycle " + num(reads[0].cycle) + " is " + to_string(reads[0].ax) +
               ", expected " + to_string(first) + " once ARREADY rose at cycle " + num(rig.stop + HELD_IN_STOP));
      for (size_t n = 1; n < reads.size(); ++n)
        h.fail("AR " + to_string(reads[n].ax) + " left system port " + num(port) + " at cycle " +
               num(reads[n].cycle) + ", after the AR handshake in fail-stop");
      for (uint64_t c = reads[0].cycle + 1; c <= rig.last_cycle(); ++c)
        if (rig.sample(port, c).req.ar_valid) {
          h.fail("ARVALID high at cycle " + num(c) + " after the AR handshake in fail-stop, " +
                 to_string(rig.sample(port, c).req.ar));
          break;
        }
    }
    rig.check_no_rise(port);
    rig.check_bursts(port);
    rig.check_other_port();
    rig.check_stopped();
    std::printf("port %d: %zu reads taken from the core, injection at %llu, fail-stop at %llu, %zu AR handshakes "
                "after it\n",
                port, taken, (unsigned long long)injected, (unsigned long long)rig.stop, reads.size());
  }
  rig.check_script();
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// AW presented with a second one behind it
// ============================================================================
// Core --source makes three writes in split mode against held AWREADY and
// WREADY. The port presents the first AW, takes the second, and the third
// waits in the core. After fail-stop both readies rise. Both AWs must leave
// in order, the third never, and the W beats must complete both bursts with
// zero strobes, except a beat presented when fail-stop started.
void test_split_failstop_aw(const Options &o, int argc, char **argv, Failures &failures) {
  Random rng(o.seed * 3571 + 9);
  Script script;
  uint8_t lengths[WRITE_BURSTS] = {uint8_t(rng.below(16)), uint8_t(rng.below(16)), FULL_LEN};
  for (int n = 0; n < WRITE_BURSTS; ++n)
    script.add(burst(WRITE_PAGE + uint64_t(n) * 0x100, lengths[n], uint8_t(n + 7)), true, rng);
  script.seal();
  uint64_t settle = rng.below(12);
  const AxiAx &ahead  = script.writes[0]->ax;
  const AxiAx &behind = script.writes[1]->ax;

  SplitRig rig(o, script, argc, argv);
  Harness &h = rig.h;
  int port   = rig.port;

  bool ok = rig.enter_split();
  if (ok) {
    h.system_port(port).hold_aw_ready(true);
    h.system_port(port).hold_w_ready(true);
    ok = h.run_until(
        [&] {
          return rig.last(port).req.aw_valid && rig.core_aw[size_t(port)] >= 2 && h.core_driven(port).aw_valid &&
                 !h.core_in(port).aw_ready;
        },
        SPLIT_START + 2000, "core " + num(port) + "'s AWREADY low behind two taken writes");
  }
  uint64_t injected = NEVER;
  bool     w_presented = false;
  AxiW     presented;
  if (ok) {
    if (rig.last(port).req.aw != ahead)
      h.fail("system port " + num(port) + " presents " + to_string(rig.last(port).req.aw) + ", expected " +
             to_string(ahead));
    h.run(settle);
    injected = h.now();
    ok       = rig.inject();
  }
  if (ok) {
    rig.run_into_stop();
    const Sample &at_stop = rig.sample(port, rig.stop);
    w_presented           = at_stop.req.w_valid;
    presented             = at_stop.req.w;
    h.system_port(port).hold_aw_ready(false);
    h.system_port(port).hold_w_ready(false);
    h.run(STOP_DRAIN);

    // Both AWs in order, after the readies rose
    rig.check_held(port, injected, rig.stop + HELD_IN_STOP, "presented AW",
                   [&](const Sample &s) { return s.req.aw_valid && s.req.aw == ahead; });
    const auto &writes = rig.aw[size_t(port)];
    if (writes.size() != 2 || writes[0].ax != ahead || writes[1].ax != behind) {
      std::string seen;
      for (const auto &a : writes) seen += " " + to_string(a.ax) + " at " + num(a.cycle);
      h.fail("system port " + num(port) + " accepted" + (seen.empty() ? " no AW" : seen) + ", expected " +
             to_string(ahead) + " then " + to_string(behind));
    } else if (writes[0].cycle < rig.stop + HELD_IN_STOP) {
      h.fail("AW handshake at cycle " + num(writes[0].cycle) + " while AWREADY was low");
    }

    // The presented beat as it was, every other beat with zero strobes
    const auto &beats = rig.w[size_t(port)];
    size_t expected   = size_t(ahead.len) + size_t(behind.len) + 2;
    if (beats.size() != expected)
      h.fail("system port " + num(port) + " sent " + num(beats.size()) + " W beats, expected " + num(expected));
    if (w_presented) {
      rig.check_held(port, rig.stop, rig.stop + HELD_IN_STOP, "presented W beat",
                     [&](const Sample &s) { return s.req.w_valid && s.req.w == presented; });
      const AxiW &script_beat = script.writes[0]->beats[0];
      if (!(presented == script_beat))
        h.fail("W beat presented at fail-stop has WDATA " + hex(presented.data) + " WSTRB " + hex(presented.strb) +
               ", expected the first beat of " + to_string(ahead));
    }
    for (size_t n = 0; n < beats.size(); ++n) {
      bool keeps = w_presented && n == 0;
      if (keeps && !(beats[n].w == presented))
        h.fail("presented W beat left with WDATA " + hex(beats[n].w.data) + " WSTRB " + hex(beats[n].w.strb) +
               ", presented with " + hex(presented.data) + " WSTRB " + hex(presented.strb));
      if (!keeps && beats[n].w.strb) {
        h.fail("W beat " + num(n) + " left at cycle " + num(beats[n].cycle) + " in fail-stop with WSTRB " +
               hex(beats[n].w.strb) + ", expected 0");
        break;
      }
    }
    rig.check_no_rise(port);
    rig.check_bursts(port);
    rig.check_other_port();
    rig.check_stopped();
    std::printf("port %d: lengths %d and %d, injection at %llu, W beat %s at fail-stop (cycle %llu), %zu AWs and "
                "%zu W beats after it\n",
                port, ahead.len + 1, behind.len + 1, (unsigned long long)injected,
                w_presented ? "presented" : "not presented", (unsigned long long)rig.stop, writes.size(), beats.size());
  }
  rig.check_script();
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct PortsSplitRegistrar {
  PortsSplitRegistrar() {
    auto &r                   = test_registry();
    r["split_failstop_w"]     = test_split_failstop_w;
    r["split_failstop_ar"]    = test_split_failstop_ar;
    r["split_failstop_aw"]    = test_split_failstop_aw;
  }
} ports_split_registrar;

}  // namespace
