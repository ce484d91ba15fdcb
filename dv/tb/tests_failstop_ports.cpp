// ============================================================================
// tests_failstop_ports.cpp  Random fail-stop under system-port backpressure
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// ----------------------------------------------------------------------------
// Timing of one round
// ----------------------------------------------------------------------------
constexpr uint32_t QUIET_TIMER   = 100000;
constexpr uint32_t LOCK_TIMER    = 300;
constexpr uint32_t TIMER_SPAN    = 600;
constexpr uint64_t TRAFFIC_MIN   = 300;
constexpr uint64_t TRAFFIC_SPAN  = 900;
constexpr uint64_t AIM_WAIT      = 600;
constexpr uint64_t STOP_WAIT     = 64;
constexpr uint64_t STALL_AFTER   = 20;
constexpr uint64_t STALL_SPAN    = 200;
// Once the readies are high a port owes at most nine bursts of 16 beats (the
// eight writes outstanding and the one held behind the presented AW), which
// leave at one beat per cycle, plus the register stages on the way.
constexpr uint64_t DRAIN_BOUND   = 9 * MAX_BEATS + 64;
constexpr uint64_t QUIET_CYCLES  = 200;

enum Channel { WRITE_ADDRESS, WRITE_DATA, READ_ADDRESS, CHANNELS };

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

std::string beat(const AxiW &w) {
  return "WDATA " + hex(w.data) + " WSTRB " + hex(w.strb) + " WLAST " + std::to_string(w.last);
}

// ----------------------------------------------------------------------------
// Ready of one system channel, low for random stretches
// ----------------------------------------------------------------------------
struct Stall {
  bool     on    = false;
  bool     low   = false;
  uint64_t until = 0;

  void step(Random &pace, uint64_t now) {
    if (!on) {
      low = false;
      return;
    }
    if (now < until) return;
    low = !low;
    uint64_t length = !low ? 1 + pace.below(24) : pace.chance(0.7) ? 1 + pace.below(4) : 8 + pace.below(72);
    until           = now + length;
  }

  void extend(uint64_t now, uint64_t cycles) {
    low   = true;
    until = std::max(until, now + cycles);
  }
};

// ----------------------------------------------------------------------------
// Fail-stop rules at one system port
// ----------------------------------------------------------------------------
class PortWatch {
 public:
  PortWatch(Harness &h, int port) : h_(h), port_(port) {}

  void accepted_aw() { aw_credit_++; }
  void accepted_ar() { ar_credit_++; }
  void observe(const AxiReq &req, const AxiRsp &rsp, uint64_t cycle, bool stop, bool first, bool split);
  void finish();
  void summary() const;

  bool owed() const { return !aw_lens_.empty() || w_beat_ > 0; }

 private:
  enum Rule {
    AW_RISE, AR_RISE, AW_NEW, AW_EXTRA, AR_NEW, AR_EXTRA, AW_CREDIT, AR_CREDIT,
    STROBES, W_CHANGED, WLAST, W_LONG, INCOMPLETE, W_EXTRA, RULES
  };
  void report(Rule rule, uint64_t cycle, const std::string &text);
  void pair(int beats, int aw_beats, uint64_t cycle);

  Harness &h_;
  int port_;
  std::array<bool, RULES> reported_{};
  AxiReq last_;

  // Writes and reads handed over by the cores and not yet sent
  uint64_t aw_credit_ = 0, ar_credit_ = 0;

  // Bursts: AW lengths owed W beats, W bursts that ran ahead of their AW
  std::deque<int> aw_lens_;
  std::deque<int> w_ahead_;
  int w_beat_ = 0;

  // Fail-stop
  AxiReq   at_stop_;
  bool     w_held_ = false;
  size_t   owed_at_stop_ = 0;
  int      beat_at_stop_ = 0;
  int      aw_stopped_ = 0, ar_stopped_ = 0;
  uint64_t w_stopped_ = 0, w_kept_ = 0;

  // Whole round
  uint64_t aw_sent_ = 0, aw_beats_ = 0, ar_sent_ = 0;
};

void PortWatch::report(Rule rule, uint64_t cycle, const std::string &text) {
  if (reported_[rule]) return;
  reported_[rule] = true;
  h_.fail("port " + std::to_string(port_) + " cycle " + std::to_string(cycle) + ": " + text);
}

void PortWatch::pair(int beats, int aw_beats, uint64_t cycle) {
  if (beats != aw_beats)
    report(WLAST, cycle, "WLAST after " + std::to_string(beats) + " beats, AWLEN gives " + std::to_string(aw_beats));
}

void PortWatch::observe(const AxiReq &req, const AxiRsp &rsp, uint64_t cycle, bool stop, bool first, bool split) {
  bool aw_taken = req.aw_valid && rsp.aw_ready;
  bool w_taken  = req.w_valid && rsp.w_ready;
  bool ar_taken = req.ar_valid && rsp.ar_ready;

  // What the port presents in the first fail-stop cycle
  if (first) {
    at_stop_      = req;
    w_held_       = req.w_valid;
    owed_at_stop_ = aw_lens_.size();
    beat_at_stop_ = w_beat_;
  }

  // No address valid rises
  if (stop && req.aw_valid && !last_.aw_valid)
    report(AW_RISE, cycle, "AWVALID rose in fail-stop, " + to_string(req.aw));
  if (stop && req.ar_valid && !last_.ar_valid)
    report(AR_RISE, cycle, "ARVALID rose in fail-stop, " + to_string(req.ar));

  // Address handshakes in fail-stop
  if (stop && aw_taken) {
    aw_stopped_++;
    if (aw_stopped_ == 1 && !(at_stop_.aw_valid && req.aw == at_stop_.aw))
      report(AW_NEW, cycle, "AW " + to_string(req.aw) + " sent in fail-stop was not presented at its start");
    if (aw_stopped_ > (split ? 2 : 1))
      report(AW_EXTRA, cycle, "AW " + to_string(req.aw) + " is AW number " + std::to_string(aw_stopped_) +
                                  " sent in fail-stop");
  }
  if (stop && ar_taken) {
    ar_stopped_++;
    if (ar_stopped_ == 1 && !(at_stop_.ar_valid && req.ar == at_stop_.ar))
      report(AR_NEW, cycle, "AR " + to_string(req.ar) + " sent in fail-stop was not presented at its start");
    if (ar_stopped_ > 1)
      report(AR_EXTRA, cycle, "AR " + to_string(req.ar) + " follows an AR handshake made in fail-stop");
  }

  // Every address sent was handed over by a core
  if (aw_taken) {
    if (aw_credit_ == 0)
      report(AW_CREDIT, cycle, "AW " + to_string(req.aw) + " sent with no write accepted from the core");
    else
      aw_credit_--;
  }
  if (ar_taken) {
    ar_sent_++;
    if (ar_credit_ == 0)
      report(AR_CREDIT, cycle, "AR " + to_string(req.ar) + " sent with no read accepted from the core");
    else
      ar_credit_--;
  }

  // Write bursts, W beats may run ahead of their AW
  if (aw_taken) {
    aw_sent_++;
    aw_beats_ += req.aw.len + 1;
    if (!w_ahead_.empty()) {
      pair(w_ahead_.front(), req.aw.len + 1, cycle);
      w_ahead_.pop_front();
    } else {
      aw_lens_.push_back(req.aw.len + 1);
    }
  }
  if (stop && w_held_ && (!req.w_valid || !(req.w == at_stop_.w))) {
    report(W_CHANGED, cycle,
           "W beat presented at the start of fail-stop (" + beat(at_stop_.w) + ") " +
               (req.w_valid ? "changed to " + beat(req.w) : "withdrawn") + " before its handshake");
    w_held_ = false;
  }
  if (w_taken) {
    if (stop) {
      w_stopped_++;
      if (req.w.strb && !w_held_)
        report(STROBES, cycle, "W beat with nonzero strobes in fail-stop, " + beat(req.w));
      if (req.w.strb) w_kept_++;
      w_held_ = false;
    }
    w_beat_++;
    if (req.w.last) {
      if (!aw_lens_.empty()) {
        pair(w_beat_, aw_lens_.front(), cycle);
        aw_lens_.pop_front();
      } else {
        w_ahead_.push_back(w_beat_);
      }
      w_beat_ = 0;
    } else if (w_beat_ >= MAX_BEATS) {
      report(W_LONG, cycle, "W burst runs past 16 beats with no WLAST");
    }
  }

  last_ = req;
}

void PortWatch::finish() {
  uint64_t cycle = h_.now();
  if (!aw_lens_.empty())
    report(INCOMPLETE, cycle, std::to_string(aw_lens_.size()) + " bursts never completed, the first after " +
                                  std::to_string(w_beat_) + " of " + std::to_string(aw_lens_.front()) + " beats");
  else if (w_beat_)
    report(INCOMPLETE, cycle, "W burst of no AW stopped after " + std::to_string(w_beat_) + " beats");
  if (!w_ahead_.empty()) report(W_EXTRA, cycle, std::to_string(w_ahead_.size()) + " W bursts sent with no AW");
}

void PortWatch::summary() const {
  std::printf("port %d at fail-stop: AW %s, W %s, AR %s, %zu bursts owed, %d beats into the current one\n", port_,
              at_stop_.aw_valid ? "presented" : "idle",
              at_stop_.w_valid ? (at_stop_.w.strb ? "presented with strobes" : "presented, zero strobes") : "idle",
              at_stop_.ar_valid ? "presented" : "idle", owed_at_stop_, beat_at_stop_);
  std::printf("port %d in fail-stop: %d AW, %d AR, %llu W beats, %llu with strobes\n", port_, aw_stopped_,
              ar_stopped_, (unsigned long long)w_stopped_, (unsigned long long)w_kept_);
  std::printf("port %d in the round: %llu AW of %llu beats, %llu AR\n", port_, (unsigned long long)aw_sent_,
              (unsigned long long)aw_beats_, (unsigned long long)ar_sent_);
}

// ----------------------------------------------------------------------------
// Both ports, the cores' side and the stalls
// ----------------------------------------------------------------------------
struct Campaign {
  Harness &h;
  bool split;
  Random pace;
  std::array<PortWatch, 2> ports;
  std::array<std::array<Stall, CHANNELS>, 2> stalls;
  bool nmi_next         = false;
  uint64_t stop_cycle   = NEVER;
  uint64_t idle_cycle   = NEVER;
  bool split_requested  = false;
  bool split_phase      = false;
  std::array<bool, 3> core_reported{false, false, false};
  bool nmi_reported     = false;

  Campaign(Harness &harness, bool split_mode, uint64_t seed)
      : h(harness), split(split_mode), pace(seed), ports{PortWatch(harness, 0), PortWatch(harness, 1)} {}

  void stall(bool on) {
    for (auto &port : stalls)
      for (auto &channel : port) channel.on = on;
  }
  void step();
  void cores(uint64_t cycle);
};

// The cores' view: what they hand over, and from the cycle after the first
// fail-stop cycle each core held in reset with no B or R valid. A beat
// already presented in the first cycle is allowed, because the core is not
// yet in reset there. In split mode nothing is taken from a core from the
// first fail-stop cycle on. In lock mode a handshake of that cycle is
// allowed, because the transfer reaches the fence S + 3 cycles later and is
// not admitted there, and the port rules show any that leaves. Core 1 of a
// 2-core lock mode sees the block's outputs S cycles late, its reset
// included.
void Campaign::cores(uint64_t cycle) {
  for (int c = 0; c < h.core_count(); ++c) {
    const CoreOut &out = h.core_driven(c);
    const CoreIn  &in  = h.core_in(c);
    uint64_t lag       = !split && c == 1 && h.core_count() == 2 ? uint64_t(h.options.skew) : 0;
    bool stopped       = stop_cycle != NEVER && cycle >= stop_cycle + lag;
    bool held          = stopped && cycle > stop_cycle + lag;
    bool aw_taken      = out.aw_valid && in.aw_ready;
    bool w_taken       = out.w_valid && in.w_ready;
    bool ar_taken      = out.ar_valid && in.ar_ready;

    if (in.rst_n && !stopped) {
      int port = split_phase ? c : c == 0 ? 0 : -1;
      if (port == 0 || port == 1) {
        if (aw_taken) ports[size_t(port)].accepted_aw();
        if (ar_taken) ports[size_t(port)].accepted_ar();
      }
    }

    if (core_reported[size_t(c)]) continue;
    std::string core = "core " + std::to_string(c) + " cycle " + std::to_string(cycle) + ": ";
    std::string what;
    if ((split ? stopped : held) && (aw_taken || w_taken || ar_taken))
      what = std::string(aw_taken ? "AW" : w_taken ? "W" : "AR") + " admitted in fail-stop";
    else if (held && in.rst_n)
      what = "out of reset in fail-stop";
    else if ((held || !in.rst_n) && (in.b_valid || in.r_valid))
      what = std::string(in.b_valid ? "B" : "R") + " valid " + (in.rst_n ? "in fail-stop" : "while held in reset");
    if (!what.empty()) {
      core_reported[size_t(c)] = true;
      h.fail(core + what);
    }
  }
}

void Campaign::step() {
  uint64_t cycle = h.now() - 1;
  bool nmi       = nmi_next;
  nmi_next       = h.nmi();
  bool first     = nmi && stop_cycle == NEVER;
  if (first) stop_cycle = cycle;
  bool stop = stop_cycle != NEVER;
  if (stop && !nmi && !nmi_reported) {
    nmi_reported = true;
    h.fail("cycle " + std::to_string(cycle) + ": o_nmi fell in fail-stop");
  }

  // Split mode starts once both cores have halted for the lock exit
  if (split_requested && !split_phase && h.core_driven(0).halted && h.core_driven(1).halted) split_phase = true;

  cores(cycle);
  bool busy = false;
  for (int p = 0; p < 2; ++p) {
    const AxiReq &req = h.system_request(p);
    ports[size_t(p)].observe(req, h.system_response(p), cycle, stop, first, split);
    busy = busy || req.aw_valid || req.w_valid || req.ar_valid;
  }
  if (busy)
    idle_cycle = NEVER;
  else if (idle_cycle == NEVER)
    idle_cycle = cycle;

  // Readies of the next cycle
  for (int p = 0; p < 2; ++p) {
    auto &channel = stalls[size_t(p)];
    for (auto &s : channel) s.step(pace, h.now());
    AxiSubordinate &port = h.system_port(p);
    port.hold_w_ready(channel[WRITE_DATA].low);
    port.hold_ar_ready(channel[READ_ADDRESS].low);
    if (channel[WRITE_ADDRESS].low) port.drop_aw_ready();
  }
}

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
// System traffic only, with gathered and burst stores so that bursts are
// long and many are in flight
ProgramConfig traffic_program(const Options &o, bool ni) {
  ProgramConfig p;
  p.seed          = o.seed;
  p.ops           = 1u << 30;
  p.load_pm       = 20;
  p.store_pm      = 450;
  p.device_pm     = 10;
  p.ni_pm         = ni ? 4 : 0;
  p.bload_pm      = 10;
  p.bstore_pm     = 30;
  p.narrow_bursts = true;
  p.tcm_16ths     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  return p;
}

// B and R late by a random number of cycles per burst, readies from the stalls
SubordinateConfig late_system(const Options &o) {
  SubordinateConfig s;
  s.seed           = o.seed;
  s.valid_chance   = 0.6;
  s.latency_jitter = 60;
  return s;
}

// Sources whose injection only takes its reaction: self-test, undo log,
// register copies, or an external pair
int pick_source(Random &rng) {
  static const int fixed[3] = {SRC_SELFTEST, SRC_UNDO_UE, SRC_REG};
  uint32_t pick = rng.below(6);
  return pick < 3 ? fixed[pick] : SRC_EXT0 + int(rng.below(32));
}

void set_failstop(Harness &h, int source, uint32_t code) {
  uint32_t addr  = reg::FCU_REACT + 4 * uint32_t(source / 8);
  uint32_t shift = 4 * uint32_t(source % 8);
  h.apb_write(addr, (h.regs().value(addr) & ~(7u << shift)) | code << shift);
}

bool running(Harness &h) {
  return h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                     "start-up with the fence open");
}

bool enter_split(Harness &h, Campaign &campaign) {
  h.expect_split_entry();
  campaign.split_requested = true;
  h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
  if (!h.run_until([&] { return h.apb_read(reg::STATUS, false).data & reg::STATUS_MODE; }, 6000, "split mode"))
    return false;
  h.set_split(true);
  if (!campaign.split_phase) h.fail("split mode with no halt of both cores seen");
  return true;
}

// ----------------------------------------------------------------------------
// Moment of the injection
// ----------------------------------------------------------------------------
enum class Aim { ANY, W_STALLED, AW_STALLED, AR_STALLED, OWED };

const char *aim_name(Aim aim) {
  switch (aim) {
    case Aim::W_STALLED: return "W stalled";
    case Aim::AW_STALLED: return "AW stalled";
    case Aim::AR_STALLED: return "AR stalled";
    case Aim::OWED: return "burst owed";
    default: return "any cycle";
  }
}

// Waits for the aimed state on a port and keeps its channel stalled so that
// the state lasts into fail-stop. Returns the port, or -1 if none was seen.
int wait_for_aim(Harness &h, Campaign &campaign, Aim aim, Random &rng) {
  if (aim == Aim::ANY) return -1;
  for (uint64_t n = 0; n < AIM_WAIT; ++n) {
    for (int p = 0; p < (campaign.split ? 2 : 1); ++p) {
      const AxiReq &req = h.system_request(p);
      const AxiRsp &rsp = h.system_response(p);
      Channel channel   = WRITE_DATA;
      bool seen         = false;
      switch (aim) {
        case Aim::W_STALLED:
          seen = req.w_valid && !rsp.w_ready;
          break;
        case Aim::AW_STALLED:
          seen    = req.aw_valid && !rsp.aw_ready;
          channel = WRITE_ADDRESS;
          break;
        case Aim::AR_STALLED:
          seen    = req.ar_valid && !rsp.ar_ready;
          channel = READ_ADDRESS;
          break;
        case Aim::OWED:
          seen = campaign.ports[size_t(p)].owed();
          break;
        default:
          break;
      }
      if (seen) {
        campaign.stalls[size_t(p)][channel].extend(h.now(), 10 + rng.below(40));
        return p;
      }
    }
    h.cycle();
  }
  return -1;
}

// ============================================================================
// Random fail-stop with traffic from the cores, --filter lock or split
// ============================================================================
// One round runs from a block reset to the end of its fail-stop. Each round
// draws its own source, reaction, epoch length, traffic time and aim.
void run_round(Harness &h, bool split, Random &rng, int round) {
  bool ni        = !split && rng.chance(0.5);
  int source     = pick_source(rng);
  uint32_t code  = REACT_FAILSTOP + rng.below(4);
  uint32_t timer = split ? QUIET_TIMER : LOCK_TIMER + rng.below(TIMER_SPAN);
  Aim aim        = Aim(rng.below(5));

  // Block reset, the reaction and the epoch length
  for (int p = 0; p < 2; ++p) {
    h.system_port(p).hold_w_ready(false);
    h.system_port(p).hold_ar_ready(false);
  }
  h.set_observer({});
  h.set_split(false);
  h.reset_system_space();
  power_up(h, [&] {
    h.apb_write(reg::EPOCH_TIMER, timer);
    if (ni) {
      h.apb_write(reg::REGION_BASE, uint32_t(NIDEV_BASE >> 12));
      h.apb_write(reg::REGION_LIMIT, uint32_t((NIDEV_BASE + NIDEV_SIZE - 1) >> 12));
      h.apb_write(reg::REGION_EN, 1);
    }
    set_failstop(h, source, code);
  });
  Campaign campaign(h, split, rng.next());
  h.set_observer([&] { campaign.step(); });

  bool ok = running(h);
  if (ok && split) ok = enter_split(h, campaign);

  // Traffic under stalls, then the injection
  uint64_t injected = NEVER, released = NEVER;
  int aimed         = -1;
  if (ok) {
    campaign.stall(true);
    h.run(TRAFFIC_MIN + rng.below(TRAFFIC_SPAN));
    aimed    = wait_for_aim(h, campaign, aim, rng);
    injected = h.now();
    h.apb_write(source < 32 ? reg::FCU_INJECT_LO : reg::FCU_INJECT_HI, 1u << (source % 32));
    ok = h.run_until([&] { return campaign.stop_cycle != NEVER; }, STOP_WAIT, "o_nmi after the injection");
  }

  // Stalls go on into fail-stop, then every ready is high
  if (ok) {
    h.run(STALL_AFTER + rng.below(STALL_SPAN));
    campaign.stall(false);
    released = h.now();
    ok       = h.run_until([&] { return campaign.idle_cycle != NEVER; }, DRAIN_BOUND,
                           "no valid on either system port after the readies rose");
    if (!ok)
      for (int p = 0; p < 2; ++p) {
        const AxiReq &req = h.system_request(p);
        if (req.aw_valid || req.w_valid || req.ar_valid)
          h.fail("port " + std::to_string(p) + " still presents" + (req.aw_valid ? " AW" : "") +
                 (req.w_valid ? " W" : "") + (req.ar_valid ? " AR" : "") + " " + std::to_string(DRAIN_BOUND) +
                 " cycles after the readies rose");
      }
    uint64_t idle = campaign.idle_cycle;
    h.run(QUIET_CYCLES);
    if (ok && campaign.idle_cycle != idle) h.fail("a system port presents a valid again after it was idle");
  }

  // Final state
  if (ok) {
    for (auto &port : campaign.ports) port.finish();
    if (!(h.apb_read(reg::STATUS, false).data & reg::STATUS_FAILSTOP)) h.fail("STATUS.FAILSTOP clear");
    if (h.pins_toggling(8)) h.fail("fail-safe pins still toggle in fail-stop");
  }

  std::string found = aim == Aim::ANY ? "" : aimed >= 0 ? " on port " + std::to_string(aimed) : " not seen";
  std::printf("round %d: %s mode, source %d (reaction %u)%s, epoch timer %u, aim %s%s\n", round,
              split ? "split" : "lock", source, code, ni ? ", non-idempotent region" : "", timer, aim_name(aim),
              found.c_str());
  if (campaign.stop_cycle != NEVER) {
    std::printf("injected at cycle %llu, fail-stop at cycle %llu, readies high at cycle %llu, idle from cycle %llu\n",
                (unsigned long long)injected, (unsigned long long)campaign.stop_cycle, (unsigned long long)released,
                (unsigned long long)campaign.idle_cycle);
    for (int p = 0; p < (split ? 2 : 1); ++p) campaign.ports[size_t(p)].summary();
  }
  h.set_observer({});
}

// Rounds from --injections, 4 by default
void test_failstop_ports(const Options &o, int argc, char **argv, Failures &failures) {
  bool split = o.filter == "split";
  if (!split && o.filter != "lock") {
    failures.push_back("--filter must be lock or split, not '" + o.filter + "'");
    return;
  }
  int rounds = o.injections > 0 ? o.injections : 4;
  Random rng(o.seed * 6151 + (split ? 1 : 0));
  Harness h(o, traffic_program(o, !split), late_system(o), argc, argv);
  std::printf("%s mode, %d cores, skew %d, %d rounds\n", split ? "split" : "lock", h.core_count(), o.skew, rounds);
  for (int round = 0; round < rounds && !h.failed(); ++round) run_round(h, split, rng, round);
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct FailstopPortsRegistrar {
  FailstopPortsRegistrar() { test_registry()["failstop_ports"] = test_failstop_ports; }
} failstop_ports_registrar;

}  // namespace
