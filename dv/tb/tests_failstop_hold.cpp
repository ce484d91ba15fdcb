// ============================================================================
// tests_failstop_hold.cpp  Split-mode fail-stop at a stalled system port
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

constexpr uint64_t WRITE_PAGE   = MEM_BASE + 0x74000;
constexpr uint64_t READ_PAGE    = MEM_BASE + 0x75000;
constexpr uint64_t SETTLE_MIN   = 4;
constexpr uint32_t SETTLE_SPAN  = 12;
constexpr uint8_t  FULL_STROBES = 0xff;

// ----------------------------------------------------------------------------
// Scripts
// ----------------------------------------------------------------------------
void add_write(BusScript &script, const AxiAx &ax, Random &rng) {
  ScriptItem item;
  item.write = true;
  item.ax    = ax;
  item.delay = SPLIT_START;
  for (int n = 0; n <= ax.len; ++n) {
    AxiW w;
    w.data = rng.next();
    w.strb = FULL_STROBES;
    w.last = n == ax.len;
    item.beats.push_back(w);
  }
  script.items.push_back(item);
}

void add_read(BusScript &script, const AxiAx &ax) {
  ScriptItem item;
  item.ax    = ax;
  item.delay = SPLIT_START;
  script.items.push_back(item);
}

// ----------------------------------------------------------------------------
// Rig
// ----------------------------------------------------------------------------
class HoldRig : public SplitRig {
 public:
  HoldRig(const Options &o, std::shared_ptr<const BusScript> script, int argc, char **argv)
      : SplitRig(o, std::move(script), default_system(o), argc, argv) {}

  uint64_t release_cycle() const { return stop + HELD_IN_STOP; }

  // The other core's accesses complete, so its port is idle at fail-stop.
  bool wait_other_idle() {
    return h.run_until(
        [&] {
          const AxiReq &req = last(other).req;
          return !req.aw_valid && !req.w_valid && !req.ar_valid && h.system_port(other).idle() &&
                 h.core(other).script_engine()->done();
        },
        SPLIT_START + 2000, "core " + num(other) + "'s accesses done on system port " + num(other));
  }

  bool inject(uint64_t settle) {
    h.run(settle);
    return SplitRig::inject();
  }

  // The stalled ready rises after twenty fail-stop cycles.
  void release(const std::function<void()> &raise) {
    if (h.now() < release_cycle()) h.run(release_cycle() - h.now());
    raise();
    h.run(STOP_DRAIN);
  }

  // First cycle of the run of cycles up to cycle in which the predicate holds
  uint64_t held_since(int p, uint64_t cycle, const SamplePredicate &held) const {
    if (cycle < first_cycle_ || !held(sample(p, cycle))) return NEVER;
    while (cycle > first_cycle_ && held(sample(p, cycle - 1))) cycle--;
    return cycle;
  }

  // No valid at all on the idle port from the injection on
  void check_other_quiet() {
    for (uint64_t c = injected; c <= last_cycle(); ++c) {
      const AxiReq &req = sample(other, c).req;
      if (req.aw_valid || req.w_valid || req.ar_valid) {
        std::string valid = req.aw_valid ? "AWVALID" : req.w_valid ? "WVALID" : "ARVALID";
        h.fail("system port " + num(other) + " presents " + valid + " at cycle " + num(c) +
               ", after its core's accesses were done (injection at " + num(injected) + ")");
        return;
      }
    }
    check_no_rise(other);
  }

  void check_common() {
    check_no_rise(port);
    check_bursts(port);
    check_other_quiet();
    check_stopped();
  }
};

// ============================================================================
// W beat held at WREADY
// ============================================================================
// Core --source writes one 16-beat burst in split mode, and its system port
// holds WREADY low from beat k on. The other core's identical burst has
// completed on its own port. WREADY rises twenty cycles into fail-stop. The
// beats ahead of k must have left as written, beat k with its strobes and
// every later beat with zero strobes.
void test_failstop_hold_w(const Options &o, int argc, char **argv, Failures &failures) {
  Random rng(o.seed * 4099 + 5);
  auto   script = std::make_shared<BusScript>();
  add_write(*script, burst(WRITE_PAGE, FULL_LEN, uint8_t(1 + rng.below(15))), rng);
  const ScriptItem &item      = script->items[0];
  size_t            held_beat = rng.below(FULL_LEN);
  uint64_t          settle    = SETTLE_MIN + rng.below(SETTLE_SPAN);
  const AxiW       &want      = item.beats[held_beat];

  HoldRig  rig(o, script, argc, argv);
  Harness &h       = rig.h;
  int      port    = rig.port;
  bool     armed   = false;
  uint64_t held_at = NEVER;
  rig.on_cycle = [&] {
    if (armed && held_at == NEVER && rig.w[size_t(port)].size() == held_beat) {
      h.system_port(port).hold_w_ready(true);
      held_at = h.now();
    }
  };
  SamplePredicate presents = [&](const Sample &s) { return s.req.w_valid && s.req.w == want; };

  bool ok = rig.enter_split();
  if (ok) {
    armed = true;
    ok    = h.run_until([&] { return held_at != NEVER && rig.last(port).req.w_valid; }, SPLIT_START + 2000,
                        "beat " + num(held_beat) + " presented on system port " + num(port)) &&
         rig.wait_other_idle();
  }
  if (ok) {
    const AxiW &presented = rig.last(port).req.w;
    if (!(presented == want))
      h.fail("system port " + num(port) + " presents WDATA " + hex(presented.data) + " WSTRB " + hex(presented.strb) +
             ", expected beat " + num(held_beat) + " (" + hex(want.data) + " WSTRB " + hex(want.strb) + ")");
    ok = rig.inject(settle);
  }
  if (ok) {
    uint64_t from   = rig.held_since(port, rig.injected, presents);
    size_t   behind = rig.core_w[size_t(port)] - held_beat - 1;
    rig.release([&] { h.system_port(port).hold_w_ready(false); });

    // Beats ahead of the held one, as written and before fail-stop
    const auto &beats = rig.w[size_t(port)];
    for (size_t n = 0; n < held_beat && n < beats.size(); ++n)
      if (!(beats[n].w == item.beats[n]) || beats[n].cycle >= rig.stop) {
        h.fail("beat " + num(n) + " left at cycle " + num(beats[n].cycle) + " with WDATA " + hex(beats[n].w.data) +
               " WSTRB " + hex(beats[n].w.strb) + ", expected " + hex(item.beats[n].data) + " before fail-stop");
        break;
      }

    // Held beat with its strobes, every later one with none
    if (from == NEVER) {
      h.fail("held W beat not presented at the injection (cycle " + num(rig.injected) + ")");
    } else {
      rig.check_held(port, from, rig.release_cycle(), "held W beat", presents);
    }
    if (beats.size() <= held_beat) {
      h.fail("held W beat never took its handshake");
    } else {
      const Handshake &first = beats[held_beat];
      if (!(first.w == want))
        h.fail("held beat left with WDATA " + hex(first.w.data) + " WSTRB " + hex(first.w.strb) + ", presented with " +
               hex(want.data) + " WSTRB " + hex(want.strb));
      if (first.cycle < rig.release_cycle())
        h.fail("held beat took a handshake at cycle " + num(first.cycle) + " while WREADY was low");
      for (size_t n = held_beat + 1; n < beats.size(); ++n)
        if (beats[n].w.strb) {
          h.fail("beat " + num(n) + " left at cycle " + num(beats[n].cycle) + " in fail-stop (from cycle " +
                 num(rig.stop) + ") with WSTRB " + hex(beats[n].w.strb) + ", expected 0");
          break;
        }
    }
    if (rig.aw[size_t(port)].size() != 1 || rig.aw[size_t(port)][0].cycle >= rig.stop)
      h.fail("system port " + num(port) + " took " + num(rig.aw[size_t(port)].size()) +
             " AWs, expected the one of the burst before fail-stop");
    rig.check_common();
    std::printf("port %d: beat %zu held from cycle %llu, %zu beats taken behind it, injection at %llu, fail-stop "
                "at %llu, %zu beats sent\n",
                port, held_beat, (unsigned long long)from, behind, (unsigned long long)rig.injected,
                (unsigned long long)rig.stop, beats.size());
  }
  rig.check_script();
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// AR held at ARREADY with a second one behind it
// ============================================================================
// Core --source makes two reads against a held ARREADY, so the port presents
// the first and takes the second. ARREADY rises twenty cycles into
// fail-stop. The presented AR must stay until its handshake, which must be
// the only one, and ARVALID must stay low after it.
void test_failstop_hold_ar(const Options &o, int argc, char **argv, Failures &failures) {
  Random rng(o.seed * 5153 + 11);
  auto   script = std::make_shared<BusScript>();
  add_read(*script, burst(READ_PAGE, uint8_t(rng.below(4)), 4));
  add_read(*script, burst(READ_PAGE + 0x100, uint8_t(rng.below(4)), 5));
  uint64_t     settle = SETTLE_MIN + rng.below(SETTLE_SPAN);
  const AxiAx &first  = script->items[0].ax;

  HoldRig  rig(o, script, argc, argv);
  Harness &h    = rig.h;
  int      port = rig.port;
  SamplePredicate presents = [&](const Sample &s) { return s.req.ar_valid && s.req.ar == first; };

  bool ok = rig.enter_split();
  if (ok) {
    h.system_port(port).hold_ar_ready(true);
    ok = h.run_until([&] { return rig.last(port).req.ar_valid && rig.core_ar[size_t(port)] >= 2; },
                     SPLIT_START + 2000, "the second AR taken behind the presented one") &&
         rig.wait_other_idle();
  }
  if (ok) {
    if (!presents(rig.last(port)))
      h.fail("system port " + num(port) + " presents " + to_string(rig.last(port).req.ar) + ", expected " +
             to_string(first));
    ok = rig.inject(settle);
  }
  if (ok) {
    uint64_t from = rig.held_since(port, rig.injected, presents);
    rig.release([&] { h.system_port(port).hold_ar_ready(false); });

    // Exactly the presented AR, and nothing after it
    const auto &reads = rig.ar[size_t(port)];
    if (reads.empty()) {
      h.fail("presented AR never took its handshake");
    } else {
      rig.check_held(port, from == NEVER ? rig.injected : from, reads[0].cycle, "presented AR", presents);
      if (reads[0].ax != first || reads[0].cycle < rig.release_cycle())
        h.fail("first AR handshake at cycle " + num(reads[0].cycle) + " is " + to_string(reads[0].ax) +
               ", expected " + to_string(first) + " once ARREADY rose after cycle " + num(rig.release_cycle()));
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
    if (!rig.aw[size_t(port)].empty() || !rig.w[size_t(port)].empty())
      h.fail("system port " + num(port) + " sent a write, the script has none");
    rig.check_common();
    std::printf("port %d: AR presented from cycle %llu, %zu reads taken from the core, injection at %llu, "
                "fail-stop at %llu, %zu AR handshakes, the first at %llu\n",
                port, (unsigned long long)from, rig.core_ar[size_t(port)], (unsigned long long)rig.injected,
                (unsigned long long)rig.stop, reads.size(),
                (unsigned long long)(reads.empty() ? NEVER : reads[0].cycle));
  }
  rig.check_script();
  h.check_no_corruption();
  adopt(h, failures);
}

// ============================================================================
// AW held at AWREADY with a second one behind it
// ============================================================================
// Core --source makes two writes against a held AWREADY, so the port
// presents the first AW and takes the second. WREADY stays high, or with
// --filter w falls once a seeded number of beats has left. The readies rise
// twenty cycles into fail-stop. Both AWs must leave in order. The W beats
// that left before fail-stop keep their data and strobes, as does a beat
// presented in the first fail-stop cycle, and every later beat must have
// zero strobes.
void test_failstop_hold_aw(const Options &o, int argc, char **argv, Failures &failures) {
  Random rng(o.seed * 6007 + 13);
  auto   script = std::make_shared<BusScript>();
  add_write(*script, burst(WRITE_PAGE, uint8_t(rng.below(16)), 7), rng);
  add_write(*script, burst(WRITE_PAGE + 0x100, uint8_t(rng.below(16)), 8), rng);
  uint64_t     settle = SETTLE_MIN + rng.below(SETTLE_SPAN);
  const AxiAx &ahead  = script->items[0].ax;
  const AxiAx &behind = script->items[1].ax;

  std::vector<AxiW> written = script->items[0].beats;
  written.insert(written.end(), script->items[1].beats.begin(), script->items[1].beats.end());
  bool   hold_w    = o.filter == "w";
  size_t w_held_at = rng.below(uint32_t(written.size()));

  HoldRig  rig(o, script, argc, argv);
  Harness &h     = rig.h;
  int      port  = rig.port;
  bool     armed = false;
  rig.on_cycle = [&] {
    if (armed && rig.w[size_t(port)].size() == w_held_at) {
      h.system_port(port).hold_w_ready(true);
      armed = false;
    }
  };
  SamplePredicate presents = [&](const Sample &s) { return s.req.aw_valid && s.req.aw == ahead; };

  bool ok = rig.enter_split();
  if (ok) {
    armed = hold_w;
    h.system_port(port).hold_aw_ready(true);
    ok = h.run_until([&] { return rig.last(port).req.aw_valid && rig.core_aw[size_t(port)] >= 2; },
                     SPLIT_START + 2000, "the second AW taken behind the presented one") &&
         rig.wait_other_idle();
  }
  if (ok) {
    if (!presents(rig.last(port)))
      h.fail("system port " + num(port) + " presents " + to_string(rig.last(port).req.aw) + ", expected " +
             to_string(ahead));
    ok = rig.inject(settle);
  }
  if (ok) {
    uint64_t from        = rig.held_since(port, rig.injected, presents);
    bool     w_presented = false;
    AxiW     presented;
    rig.release([&] {
      w_presented = rig.sample(port, rig.stop).req.w_valid;
      presented   = rig.sample(port, rig.stop).req.w;
      h.system_port(port).hold_aw_ready(false);
      h.system_port(port).hold_w_ready(false);
    });

    // Both AWs in order, after AWREADY rose
    const auto &writes = rig.aw[size_t(port)];
    if (writes.size() != 2 || writes[0].ax != ahead || writes[1].ax != behind) {
      std::string seen;
      for (const auto &a : writes) seen += " " + to_string(a.ax) + " at " + num(a.cycle);
      h.fail("system port " + num(port) + " accepted" + (seen.empty() ? " no AW" : seen) + ", expected " +
             to_string(ahead) + " then " + to_string(behind));
    } else {
      rig.check_held(port, from == NEVER ? rig.injected : from, writes[0].cycle, "presented AW", presents);
      if (writes[0].cycle < rig.release_cycle())
        h.fail("AW handshake at cycle " + num(writes[0].cycle) + " while AWREADY was low");
    }

    // Beats before fail-stop and the one presented then as written, the rest cut
    const auto &beats = rig.w[size_t(port)];
    if (beats.size() != written.size())
      h.fail("system port " + num(port) + " sent " + num(beats.size()) + " W beats, expected " + num(written.size()));
    size_t cut = 0;
    for (size_t n = 0; n < beats.size() && n < written.size(); ++n) {
      const Handshake &beat = beats[n];
      bool  before          = beat.cycle < rig.stop;
      bool  kept            = !before && w_presented && (n == 0 || beats[n - 1].cycle < rig.stop);
      if (before || kept) {
        if (!(beat.w == written[n])) {
          h.fail("W beat " + num(n) + " left at cycle " + num(beat.cycle) + " with WDATA " + hex(beat.w.data) +
                 " WSTRB " + hex(beat.w.strb) + ", expected " + hex(written[n].data) + " WSTRB " +
                 hex(written[n].strb) + (kept ? ", as presented at fail-stop" : ""));
          break;
        }
        if (kept) rig.check_held(port, rig.stop, beat.cycle, "W beat presented at fail-stop", [&](const Sample &s) {
          return s.req.w_valid && s.req.w == presented;
        });
      } else if (beat.w.strb) {
        h.fail("W beat " + num(n) + " left at cycle " + num(beat.cycle) + " in fail-stop (from cycle " +
               num(rig.stop) + ") with WSTRB " + hex(beat.w.strb) + ", expected 0");
        break;
      } else {
        cut++;
      }
    }
    if (!rig.ar[size_t(port)].empty()) h.fail("system port " + num(port) + " sent a read, the script has none");
    rig.check_common();
    std::string w_state = hold_w ? "held after " + num(w_held_at) + " beats" : "high";
    std::printf("port %d: lengths %d and %d, WREADY %s, AW presented from cycle %llu, injection at %llu, W beat "
                "%s at fail-stop (cycle %llu), %zu AWs and %zu W beats sent, %zu with zero strobes\n",
                port, ahead.len + 1, behind.len + 1, w_state.c_str(), (unsigned long long)from,
                (unsigned long long)rig.injected, w_presented ? "presented" : "not presented",
                (unsigned long long)rig.stop, writes.size(), beats.size(), cut);
  }
  rig.check_script();
  h.check_no_corruption();
  adopt(h, failures);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct FailstopHoldRegistrar {
  FailstopHoldRegistrar() {
    auto &r               = test_registry();
    r["failstop_hold_w"]  = test_failstop_hold_w;
    r["failstop_hold_ar"] = test_failstop_hold_ar;
    r["failstop_hold_aw"] = test_failstop_hold_aw;
  }
} failstop_hold_registrar;

}  // namespace
