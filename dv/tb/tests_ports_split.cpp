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
#include "split_rig.h"
#include "test_common.h"

using namespace hwd;
using namespace hwd::split_rig;

namespace {

using Failures = std::vector<std::string>;

constexpr uint64_t WRITE_PAGE   = MEM_BASE + 0x70000;
constexpr uint64_t READ_PAGE    = MEM_BASE + 0x71000;
constexpr int      WRITE_BURSTS = 3;
constexpr int      READ_BURSTS  = 3;

// ----------------------------------------------------------------------------
// Scripts
// ----------------------------------------------------------------------------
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

// ----------------------------------------------------------------------------
// Split-mode rig
// ----------------------------------------------------------------------------
class PortRig : public SplitRig {
 public:
  PortRig(const Options &o, const Script &script, int argc, char **argv)
      : SplitRig(o, script.bus, port_system(o), argc, argv) {}

  void check_other_port() {
    check_no_rise(other);
    check_bursts(other);
  }
};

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

  PortRig rig(o, script, argc, argv);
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

  PortRig rig(o, script, argc, argv);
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

  PortRig rig(o, script, argc, argv);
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
