// ============================================================================
// split_rig.h  Split-mode rig of the system-port fail-stop tests
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "harness.h"
#include "test_common.h"

namespace hwd {
namespace split_rig {

constexpr uint32_t QUIET_TIMER  = 100000;
constexpr uint32_t QUIET_PERIOD = 0xffff;
constexpr int      STOP_SOURCE  = 24;
constexpr uint64_t HELD_IN_STOP = 20;
constexpr uint64_t STOP_DRAIN   = 300;
constexpr uint64_t PINS_SETTLE  = 8;
constexpr uint8_t  FULL_LEN     = 15;

// Core-local cycle of the first scripted access. The lock exit is over by
// then, so every access of the script is made in split mode.
constexpr uint32_t SPLIT_START  = 2000;

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

inline std::string num(uint64_t value) { return std::to_string(value); }

inline void set_reaction(Harness &h, int source, uint32_t reaction) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | reaction << shift);
}

inline AxiAx burst(uint64_t addr, uint8_t len, uint8_t id) {
  AxiAx ax;
  ax.id   = id;
  ax.addr = addr;
  ax.len  = len;
  return ax;
}

// ----------------------------------------------------------------------------
// Rig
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

using SamplePredicate = std::function<bool(const Sample &)>;

// Both system ports are traced every cycle, with the handshakes of both
// ports and of cores 0 and 1.
class SplitRig {
 public:
  SplitRig(const Options &o, std::shared_ptr<const BusScript> script, const SubordinateConfig &system, int argc,
           char **argv)
      : h(o, script_program(o, std::move(script)), system, argc, argv), port(o.source == 1 ? 1 : 0), other(1 - port) {
    h.set_observer([this] { observe(); });
  }

  Harness  h;
  int      port;
  int      other;
  uint64_t split_cycle  = NEVER;
  uint64_t injected     = NEVER;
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
    injected = h.now();
    h.apb_write(reg::FCU_INJECT_LO, 1u << STOP_SOURCE);
    return h.run_until([&] { return stop != NEVER; }, 200, "fail-stop after the injection of source 24");
  }

  // Twenty cycles into fail-stop
  void run_into_stop() {
    if (h.now() < stop + HELD_IN_STOP) h.run(stop + HELD_IN_STOP - h.now());
  }

  // A valid that was presented without a handshake stays, with its payload.
  void check_held(int p, uint64_t from, uint64_t until, const std::string &what, const SamplePredicate &held) {
    for (uint64_t c = from; c <= until && c <= last_cycle(); ++c)
      if (!held(sample(p, c))) {
        h.fail(what + " on system port " + num(p) + " withdrawn or changed at cycle " + num(c) +
               " (presented from cycle " + num(from) + ", fail-stop at " + num(stop) + ")");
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
             " cycles after the held readies rose");
  }

  void check_script() {
    for (int c = 0; c < 2; ++c)
      for (const auto &e : h.core(c).script_engine()->errors) h.fail("core " + num(c) + " script: " + e);
  }

 protected:
  uint64_t first_cycle_ = NEVER;

 private:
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

inline void adopt(Harness &h, std::vector<std::string> &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

}  // namespace split_rig
}  // namespace hwd
