// ============================================================================
// axi_models.h  System memory, devices and AXI protocol monitor
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "hwd_types.h"

namespace hwd {

// ----------------------------------------------------------------------------
// Memory and devices behind the system ports
// ----------------------------------------------------------------------------
struct NiAccess {
  bool     write;
  uint64_t addr;
  uint64_t data;
};

class SystemSpace {
 public:
  explicit SystemSpace(uint64_t seed) : memory(seed | 1), device(0) {}

  uint64_t read(uint64_t addr, uint8_t &resp);
  void write(uint64_t addr, uint64_t data, uint8_t strb, uint8_t &resp);

  MemoryImage memory;
  MemoryImage device;
  std::vector<NiAccess> ni_log;
};

// ----------------------------------------------------------------------------
// AXI4 subordinate with latency, backpressure and per-ID order
// ----------------------------------------------------------------------------
struct SubordinateConfig {
  int    memory_latency = 40;
  int    device_latency = 20;
  int    write_latency  = 4;
  double ready_chance   = 1.0;
  double valid_chance   = 1.0;
  uint64_t seed         = 1;
  // Extra B and R latency drawn per burst, up to this many cycles
  int    latency_jitter = 0;
  // R beats of bursts with different IDs may interleave
  bool   interleave     = false;
  // Memory writes take effect at their B, so a read sent before it sees the old data
  bool   write_at_b     = false;
  // R bytes outside the lanes of a narrow beat carry random values
  bool   garble_lanes   = false;
  // Exclusive monitor with one reservation per ID: an exclusive read
  // answers EXOKAY, and an exclusive write to an unbroken reservation is
  // performed and answered EXOKAY, any other is dropped with OKAY
  bool   exclusive      = false;
  // Changes the data and response of each read beat once the space has
  // answered it, so that responses can differ from beat to beat
  std::function<void(const AxiAx &ar, int beat, uint64_t &data, uint8_t &resp)> read_beat;
};

class AxiSubordinate {
 public:
  AxiSubordinate(const std::string &name, SystemSpace &space, const SubordinateConfig &config);

  const AxiRsp &out() const { return out_; }
  void step(const AxiReq &req);
  void reset();
  bool idle() const;

  // Ready held low while set, from the current cycle on
  void hold_aw_ready(bool held) {
    hold_aw_ = held;
    if (held) out_.aw_ready = false;
  }
  void hold_ar_ready(bool held) {
    hold_ar_ = held;
    if (held) out_.ar_ready = false;
  }
  void hold_w_ready(bool held) {
    hold_w_ = held;
    if (held) out_.w_ready = false;
  }
  // AWREADY low in the next cycle only, so a longer stall calls it every cycle
  void drop_aw_ready() { out_.aw_ready = false; }

  const std::vector<std::string> &errors() const { return errors_; }
  uint64_t writes_done() const { return writes_done_; }
  uint64_t reads_done() const { return reads_done_; }

 private:
  struct Deferred {
    uint64_t addr;
    uint64_t data;
    uint8_t  strb;
  };
  struct Burst {
    AxiAx    ax;
    std::vector<uint64_t> data;
    std::vector<Deferred> deferred;
    uint8_t  resp = RESP_OKAY;
    std::vector<uint8_t> beat_resp;
    uint64_t due  = 0;
    int      sent = 0;
  };

  int latency(uint64_t addr) const;
  uint64_t jitter();
  void apply_beat(const AxiAx &ax, int beat, const AxiW &w, uint8_t &resp);
  void compute_out();
  void break_reservations(uint64_t first, uint64_t last);
  void error(const std::string &text);

  std::string name_;
  SystemSpace &space_;
  SubordinateConfig config_;
  Random random_;
  AxiRsp out_;
  uint64_t cycle_ = 0;

  std::deque<AxiAx> aw_queue_;
  std::deque<AxiW>  w_queue_;
  std::vector<Deferred> w_deferred_;
  int      w_beat_ = 0;
  uint8_t  w_resp_ = RESP_OKAY;
  std::deque<Burst> b_queue_;
  std::deque<Burst> r_queue_;
  int      r_current_ = -1;
  int      b_current_ = -1;
  bool     r_taken_ = false;
  bool     hold_aw_ = false;
  bool     hold_ar_ = false;
  bool     hold_w_  = false;
  struct Reservation {
    uint64_t first, last;
  };
  std::map<uint8_t, Reservation> reservations_;
  bool     exclusive_pass_ = false;
  uint64_t writes_done_ = 0, reads_done_ = 0;
  std::vector<std::string> errors_;
};

// ----------------------------------------------------------------------------
// AXI4 protocol monitor for one port
// ----------------------------------------------------------------------------
class AxiMonitor {
 public:
  explicit AxiMonitor(const std::string &name) : name_(name) {}

  // Observes one cycle, the handshakes happen at the following edge.
  void observe(const AxiReq &req, const AxiRsp &rsp, uint64_t cycle);
  void reset();

  const std::vector<std::string> &errors() const { return errors_; }
  int max_reads() const { return max_reads_; }
  int max_writes() const { return max_writes_; }
  uint64_t aw_count() const { return aw_count_; }
  uint64_t ar_count() const { return ar_count_; }

 private:
  struct Pending {
    uint8_t id;
    int     beats;
    int     done;
  };
  void error(uint64_t cycle, const std::string &text);

  std::string name_;
  bool have_prev_ = false;
  AxiReq prev_req_;
  AxiRsp prev_rsp_;
  std::deque<int> aw_lens_;    // addresses waiting for their data
  std::deque<int> w_bursts_;   // data that ran ahead of its address
  int w_beat_ = 0;
  std::deque<Pending> writes_;   // address and last beat done, waiting for B
  std::deque<Pending> reads_;
  int max_reads_ = 0, max_writes_ = 0;
  uint64_t aw_count_ = 0, ar_count_ = 0;
  std::vector<std::string> errors_;
};

// ----------------------------------------------------------------------------
// Valid and ready stream monitor
// ----------------------------------------------------------------------------
class StreamMonitor {
 public:
  explicit StreamMonitor(const std::string &name) : name_(name) {}
  void observe(bool valid, bool ready, uint64_t data, bool last, uint64_t cycle);
  void reset() { stalled_ = false; }
  const std::vector<std::string> &errors() const { return errors_; }

 private:
  std::string name_;
  bool stalled_ = false;
  uint64_t data_ = 0;
  bool last_ = false;
  std::vector<std::string> errors_;
};

}  // namespace hwd
