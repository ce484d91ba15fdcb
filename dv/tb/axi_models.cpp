// ============================================================================
// axi_models.cpp  System memory, devices and AXI protocol monitor
// ============================================================================

#include "axi_models.h"

#include <cstdio>

namespace hwd {

std::string to_string(const AxiAx &ax) {
  char text[128];
  std::snprintf(text, sizeof text, "id %u addr 0x%010llx len %u size %u burst %u", ax.id,
                (unsigned long long)ax.addr, ax.len, ax.size, ax.burst);
  return text;
}

std::vector<uint64_t> MemoryImage::differences(const MemoryImage &other, size_t limit) const {
  std::vector<uint64_t> out;
  auto check = [&](uint64_t word) {
    if (out.size() < limit && read(word << 3) != other.read(word << 3)) out.push_back(word << 3);
  };
  for (const auto &kv : words_) check(kv.first);
  for (const auto &kv : other.words_) check(kv.first);
  return out;
}

// ----------------------------------------------------------------------------
// System space
// ----------------------------------------------------------------------------
uint64_t SystemSpace::read(uint64_t addr, uint8_t &resp) {
  resp = RESP_OKAY;
  switch (decode_target(addr)) {
    case Target::MEMORY: return memory.read(addr);
    case Target::DEVICE: return device.read(addr);
    case Target::NI_DEVICE: {
      uint64_t value = uint64_t(ni_log.size()) << 16 | (addr & 0xfff);
      ni_log.push_back({false, addr, value});
      return value;
    }
    case Target::SLVERR: resp = RESP_SLVERR; return 0;
    default: resp = RESP_DECERR; return 0;
  }
}

void SystemSpace::write(uint64_t addr, uint64_t data, uint8_t strb, uint8_t &resp) {
  resp = RESP_OKAY;
  switch (decode_target(addr)) {
    case Target::MEMORY: memory.write(addr, data, strb); break;
    case Target::DEVICE: device.write(addr, data, strb); break;
    case Target::NI_DEVICE: ni_log.push_back({true, addr, data & strobe_mask(strb)}); break;
    case Target::SLVERR: resp = RESP_SLVERR; break;
    default: resp = RESP_DECERR; break;
  }
}

// ----------------------------------------------------------------------------
// Subordinate
// ----------------------------------------------------------------------------
AxiSubordinate::AxiSubordinate(const std::string &name, SystemSpace &space,
                               const SubordinateConfig &config)
    : name_(name), space_(space), config_(config), random_(config.seed) {
  compute_out();
}

void AxiSubordinate::error(const std::string &text) {
  if (errors_.size() < 32) errors_.push_back(name_ + " cycle " + std::to_string(cycle_) + ": " + text);
}

void AxiSubordinate::reset() {
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  r_queue_.clear();
  w_deferred_.clear();
  w_beat_    = 0;
  w_resp_    = RESP_OKAY;
  r_current_ = b_current_ = -1;
  reservations_.clear();
  exclusive_pass_ = false;
  out_       = AxiRsp();
}

bool AxiSubordinate::idle() const {
  return aw_queue_.empty() && w_queue_.empty() && b_queue_.empty() && r_queue_.empty();
}

int AxiSubordinate::latency(uint64_t addr) const {
  Target t = decode_target(addr);
  return t == Target::MEMORY ? config_.memory_latency : config_.device_latency;
}

// No draw is made without jitter, so the default stream stays as it was.
uint64_t AxiSubordinate::jitter() {
  return config_.latency_jitter > 0 ? random_.below(uint32_t(config_.latency_jitter) + 1) : 0;
}

void AxiSubordinate::apply_beat(const AxiAx &ax, int beat, const AxiW &w, uint8_t &resp) {
  uint64_t addr  = beat_address(ax, beat);
  uint8_t  lanes = beat_lanes(ax, beat);
  if (w.strb & ~lanes) error("strobes 0x" + std::to_string(w.strb) + " outside the beat lanes");
  if (config_.write_at_b && decode_target(addr) == Target::MEMORY) {
    w_deferred_.push_back({addr & ~7ull, w.data, uint8_t(w.strb & lanes)});
    return;
  }
  uint8_t beat_resp;
  space_.write(addr & ~7ull, w.data, w.strb & lanes, beat_resp);
  if (beat_resp > resp) resp = beat_resp;
}

void AxiSubordinate::break_reservations(uint64_t first, uint64_t last) {
  for (auto it = reservations_.begin(); it != reservations_.end();)
    if (ranges_overlap(first, last, it->second.first, it->second.last))
      it = reservations_.erase(it);
    else
      ++it;
}

void AxiSubordinate::step(const AxiReq &req) {
  cycle_++;

  // Writes
  if (req.aw_valid && out_.aw_ready) aw_queue_.push_back(req.aw);
  if (req.w_valid && out_.w_ready) w_queue_.push_back(req.w);
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    AxiAx ax = aw_queue_.front();
    AxiW  w  = w_queue_.front();
    w_queue_.pop_front();
    bool exclusive = config_.exclusive && ax.lock;
    if (exclusive && w_beat_ == 0) {
      uint64_t first, last;
      burst_range(ax, first, last);
      auto it         = reservations_.find(ax.id);
      exclusive_pass_ = it != reservations_.end() && it->second.first == first && it->second.last == last;
    }
    if (!exclusive || exclusive_pass_) apply_beat(ax, w_beat_, w, w_resp_);
    bool last = ++w_beat_ == ax.len + 1;
    if (w.last != last) error("WLAST wrong on beat " + std::to_string(w_beat_ - 1) + " of " + to_string(ax));
    if (last) {
      if (!exclusive || exclusive_pass_) {
        uint64_t first, end;
        burst_range(ax, first, end);
        break_reservations(first, end);
      }
      if (exclusive) reservations_.erase(ax.id);
      if (exclusive && exclusive_pass_ && w_resp_ == RESP_OKAY) w_resp_ = RESP_EXOKAY;
      Burst b;
      b.ax   = ax;
      b.resp = w_resp_;
      b.deferred.swap(w_deferred_);
      b.due  = cycle_ + (decode_target(ax.addr) == Target::MEMORY ? config_.write_latency
                                                                   : config_.device_latency) +
               jitter();
      b_queue_.push_back(b);
      aw_queue_.pop_front();
      w_beat_ = 0;
      w_resp_ = RESP_OKAY;
      writes_done_++;
    }
  }
  if (out_.b_valid && req.b_ready && b_current_ >= 0) {
    uint8_t resp;
    for (const auto &d : b_queue_[b_current_].deferred) space_.write(d.addr, d.data, d.strb, resp);
    b_queue_.erase(b_queue_.begin() + b_current_);
    b_current_ = -1;
  }

  // Reads
  if (req.ar_valid && out_.ar_ready) {
    Burst r;
    r.ax  = req.ar;
    r.due = cycle_ + latency(req.ar.addr) + jitter();
    for (int n = 0; n <= req.ar.len; ++n) {
      uint8_t resp;
      uint64_t value = space_.read(beat_address(req.ar, n) & ~7ull, resp);
      if (config_.garble_lanes) value ^= random_.next() & ~strobe_mask(beat_lanes(req.ar, n));
      if (config_.read_beat) {
        config_.read_beat(req.ar, n, value, resp);
        r.beat_resp.push_back(resp);
      }
      r.data.push_back(value);
      if (resp > r.resp) r.resp = resp;
    }
    if (config_.exclusive && req.ar.lock && r.resp == RESP_OKAY) {
      uint64_t first, last;
      burst_range(req.ar, first, last);
      reservations_[req.ar.id] = {first, last};
      r.resp                   = RESP_EXOKAY;
    }
    r_queue_.push_back(r);
  }
  if (out_.r_valid && req.r_ready && r_current_ >= 0) {
    r_taken_ = true;
    Burst &r = r_queue_[r_current_];
    if (++r.sent == r.ax.len + 1) {
      r_queue_.erase(r_queue_.begin() + r_current_);
      r_current_ = -1;
      reads_done_++;
    }
  }

  compute_out();
}

void AxiSubordinate::compute_out() {
  AxiRsp o;
  o.aw_ready = random_.chance(config_.ready_chance) && !hold_aw_;
  o.w_ready  = random_.chance(config_.ready_chance) && !hold_w_;
  o.ar_ready = random_.chance(config_.ready_chance) && !hold_ar_;

  // Oldest due response of each ID, one burst at a time
  auto pick = [&](std::deque<Burst> &queue) -> int {
    for (size_t i = 0; i < queue.size(); ++i) {
      bool older_same_id = false;
      for (size_t j = 0; j < i; ++j)
        if (queue[j].ax.id == queue[i].ax.id) older_same_id = true;
      if (!older_same_id && queue[i].due <= cycle_) return int(i);
    }
    return -1;
  };

  // A response already presented stays until taken, a new one may wait.
  bool b_hold = out_.b_valid && b_current_ >= 0;
  if (!b_hold && b_current_ < 0 && random_.chance(config_.valid_chance)) b_current_ = pick(b_queue_);
  if (b_current_ >= 0) {
    o.b_valid = true;
    o.b_id    = b_queue_[b_current_].ax.id;
    o.b_resp  = b_queue_[b_current_].resp;
  }

  bool r_hold = out_.r_valid && r_current_ >= 0 && !r_taken_;
  if (config_.interleave && !r_hold && r_current_ >= 0 && random_.chance(0.5)) {
    // Any due burst that is the oldest of its ID may send the next beat.
    std::vector<int> ready;
    for (size_t i = 0; i < r_queue_.size(); ++i) {
      bool older_same_id = false;
      for (size_t j = 0; j < i; ++j)
        if (r_queue_[j].ax.id == r_queue_[i].ax.id) older_same_id = true;
      if (!older_same_id && r_queue_[i].due <= cycle_) ready.push_back(int(i));
    }
    if (!ready.empty()) r_current_ = ready[random_.below(uint32_t(ready.size()))];
  }
  if (r_current_ < 0 && random_.chance(config_.valid_chance)) r_current_ = pick(r_queue_);
  if (r_current_ >= 0 && (r_hold || random_.chance(config_.valid_chance))) {
    const Burst &r = r_queue_[r_current_];
    o.r_valid      = true;
    o.r_id         = r.ax.id;
    o.r_data       = r.data[r.sent];
    o.r_resp       = r.beat_resp.empty() ? r.resp : r.beat_resp[size_t(r.sent)];
    o.r_last       = r.sent == r.ax.len;
  }
  r_taken_ = false;
  out_     = o;
}

// ----------------------------------------------------------------------------
// Protocol monitor
// ----------------------------------------------------------------------------
void AxiMonitor::error(uint64_t cycle, const std::string &text) {
  if (errors_.size() < 32) errors_.push_back(name_ + " cycle " + std::to_string(cycle) + ": " + text);
}

void AxiMonitor::reset() {
  have_prev_ = false;
  aw_lens_.clear();
  w_bursts_.clear();
  writes_.clear();
  reads_.clear();
  w_beat_ = 0;
}

void AxiMonitor::observe(const AxiReq &req, const AxiRsp &rsp, uint64_t cycle) {
  // Valid held with a stable payload until ready
  if (have_prev_) {
    if (prev_req_.aw_valid && !prev_rsp_.aw_ready && (!req.aw_valid || req.aw != prev_req_.aw))
      error(cycle, "AW dropped or changed before AWREADY");
    if (prev_req_.w_valid && !prev_rsp_.w_ready && (!req.w_valid || !(req.w == prev_req_.w)))
      error(cycle, "W dropped or changed before WREADY");
    if (prev_req_.ar_valid && !prev_rsp_.ar_ready && (!req.ar_valid || req.ar != prev_req_.ar))
      error(cycle, "AR dropped or changed before ARREADY");
    if (prev_rsp_.b_valid && !prev_req_.b_ready &&
        (!rsp.b_valid || rsp.b_id != prev_rsp_.b_id || rsp.b_resp != prev_rsp_.b_resp))
      error(cycle, "B dropped or changed before BREADY");
    if (prev_rsp_.r_valid && !prev_req_.r_ready &&
        (!rsp.r_valid || rsp.r_id != prev_rsp_.r_id || rsp.r_data != prev_rsp_.r_data ||
         rsp.r_resp != prev_rsp_.r_resp || rsp.r_last != prev_rsp_.r_last))
      error(cycle, "R dropped or changed before RREADY");
  }
  have_prev_ = true;
  prev_req_  = req;
  prev_rsp_  = rsp;

  // Write bursts: W may run ahead of AW, bursts pair in order
  auto pair = [&](int beats, int aw_beats) {
    if (aw_beats != beats)
      error(cycle, "WLAST after " + std::to_string(beats) + " beats, AWLEN gives " + std::to_string(aw_beats));
    for (auto &w : writes_)
      if (!w.done) {
        w.done = 1;
        break;
      }
  };
  if (req.aw_valid && rsp.aw_ready) {
    aw_count_++;
    if (req.aw.len >= MAX_BEATS) error(cycle, "AW longer than 16 beats: " + to_string(req.aw));
    writes_.push_back({req.aw.id, req.aw.len + 1, 0});
    if (!w_bursts_.empty()) {
      pair(w_bursts_.front(), req.aw.len + 1);
      w_bursts_.pop_front();
    } else {
      aw_lens_.push_back(req.aw.len + 1);
    }
  }
  if (req.w_valid && rsp.w_ready) {
    w_beat_++;
    if (req.w.last) {
      int beats = w_beat_;
      w_beat_   = 0;
      if (!aw_lens_.empty()) {
        pair(beats, aw_lens_.front());
        aw_lens_.pop_front();
      } else {
        w_bursts_.push_back(beats);
      }
    }
  }
  if (rsp.b_valid && req.b_ready) {
    auto it = writes_.begin();
    while (it != writes_.end() && !(it->id == rsp.b_id && it->done)) ++it;
    if (it == writes_.end())
      error(cycle, "B with ID " + std::to_string(rsp.b_id) + " before its write completed");
    else
      writes_.erase(it);
  }

  // Read bursts
  if (req.ar_valid && rsp.ar_ready) {
    ar_count_++;
    if (req.ar.len >= MAX_BEATS) error(cycle, "AR longer than 16 beats: " + to_string(req.ar));
    reads_.push_back({req.ar.id, req.ar.len + 1, 0});
  }
  if (rsp.r_valid && req.r_ready) {
    auto it = reads_.begin();
    while (it != reads_.end() && it->id != rsp.r_id) ++it;
    if (it == reads_.end()) {
      error(cycle, "R with ID " + std::to_string(rsp.r_id) + " and no read outstanding");
    } else {
      bool last = ++it->done == it->beats;
      if (rsp.r_last != last) error(cycle, "RLAST wrong for ID " + std::to_string(rsp.r_id));
      if (last) reads_.erase(it);
    }
  }
  max_reads_  = std::max(max_reads_, int(reads_.size()));
  max_writes_ = std::max(max_writes_, int(writes_.size()));
}

void StreamMonitor::observe(bool valid, bool ready, uint64_t data, bool last, uint64_t cycle) {
  if (stalled_ && (!valid || data != data_ || last != last_) && errors_.size() < 16)
    errors_.push_back(name_ + " cycle " + std::to_string(cycle) + ": dropped or changed before ready");
  stalled_ = valid && !ready;
  data_    = data;
  last_    = last;
}

}  // namespace hwd
