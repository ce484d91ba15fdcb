// ============================================================================
// bus_script.cpp  Scripted AXI traffic of one core
// ============================================================================

#include "bus_script.h"

#include <algorithm>
#include <string>

namespace hwd {

void ScriptEngine::reset() {
  records_.assign(script_.items.size(), ItemRecord());
  local_      = 0;
  next_write_ = 0;
  next_read_  = 0;
  aw_item_    = -1;
  ar_item_    = -1;
  w_beat_     = 0;
  w_order_.clear();
  writes_open_.clear();
  reads_open_.clear();
}

uint64_t ScriptEngine::anchor_time(const ScriptItem &item) const {
  if (item.after < 0 || item.anchor == Anchor::START) return 1;
  const ItemRecord &r = records_[size_t(item.after)];
  switch (item.anchor) {
    case Anchor::ADDRESS: return r.local_address;
    case Anchor::LAST_W:
    case Anchor::LAST_R: return r.local_last;
    case Anchor::RESPONSE: return r.local_response;
    default: return 1;
  }
}

// ----------------------------------------------------------------------------
// Handshakes
// ----------------------------------------------------------------------------
void ScriptEngine::handshakes(const CoreOut &out, const CoreIn &in, uint64_t cycle) {
  local_++;
  const auto &items = script_.items;

  if (out.aw_valid && in.aw_ready && aw_item_ >= 0) {
    ItemRecord &r    = records_[size_t(aw_item_)];
    r.address        = cycle;
    r.local_address  = local_;
    w_order_.push_back(aw_item_);
    writes_open_.push_back(aw_item_);
    aw_item_ = -1;
  }
  if (out.w_valid && in.w_ready && !w_order_.empty()) {
    int item = w_order_.front();
    if (++w_beat_ == items[size_t(item)].ax.len + 1) {
      records_[size_t(item)].last_w     = cycle;
      records_[size_t(item)].local_last = local_;
      w_order_.pop_front();
      w_beat_ = 0;
    }
  }
  if (out.b_ready && in.b_valid) {
    auto it = std::find_if(writes_open_.begin(), writes_open_.end(), [&](int item) {
      return items[size_t(item)].ax.id == in.b_id && records_[size_t(item)].last_w != NEVER;
    });
    if (it == writes_open_.end()) {
      errors.push_back("cycle " + std::to_string(cycle) + ": B with ID " + std::to_string(in.b_id) +
                       " and no write outstanding");
    } else {
      ItemRecord &r     = records_[size_t(*it)];
      r.response        = cycle;
      r.local_response  = local_;
      r.b_resp          = in.b_resp;
      writes_open_.erase(it);
    }
  }

  if (out.ar_valid && in.ar_ready && ar_item_ >= 0) {
    ItemRecord &r   = records_[size_t(ar_item_)];
    r.address       = cycle;
    r.local_address = local_;
    reads_open_.push_back(ar_item_);
    ar_item_ = -1;
  }
  if (out.r_ready && in.r_valid) {
    auto it = std::find_if(reads_open_.begin(), reads_open_.end(),
                           [&](int item) { return items[size_t(item)].ax.id == in.r_id; });
    if (it == reads_open_.end()) {
      errors.push_back("cycle " + std::to_string(cycle) + ": R with ID " + std::to_string(in.r_id) +
                       " and no read outstanding");
    } else {
      ItemRecord &r = records_[size_t(*it)];
      r.r.push_back({cycle, in.r_data, in.r_resp, in.r_last});
      bool last = int(r.r.size()) == items[size_t(*it)].ax.len + 1;
      if (last != in.r_last)
        errors.push_back("cycle " + std::to_string(cycle) + ": RLAST wrong on beat " +
                         std::to_string(r.r.size() - 1) + " of item " + std::to_string(*it));
      if (last) {
        r.local_last = local_;
        reads_open_.erase(it);
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Outputs of the next cycle
// ----------------------------------------------------------------------------
void ScriptEngine::present(CoreOut &out, bool running) {
  const auto &items = script_.items;
  uint64_t    next  = local_ + 1;

  auto next_of = [&](size_t from, bool write) {
    while (from < items.size() && items[from].write != write) from++;
    return from;
  };

  // Write address
  next_write_ = next_of(next_write_, true);
  if (aw_item_ < 0 && running && next_write_ < items.size() && writes_open_.size() < size_t(MAX_WRITES)) {
    const ScriptItem &item = items[next_write_];
    uint64_t at            = anchor_time(item);
    if (at != NEVER && at + item.delay <= next) {
      aw_item_ = int(next_write_);
      records_[next_write_].eligible = at + item.delay;
      next_write_++;
    }
  }
  if (aw_item_ >= 0) {
    out.aw_valid = true;
    out.aw       = items[size_t(aw_item_)].ax;
  }

  // Write data in address order
  bool last_beat_next = false;
  if (!w_order_.empty()) {
    const ScriptItem &item = items[size_t(w_order_.front())];
    out.w_valid            = true;
    out.w                  = item.beats[size_t(w_beat_)];
    out.w.last             = w_beat_ == item.ax.len;
    last_beat_next         = out.w.last;
  }

  // Read address
  next_read_ = next_of(next_read_, false);
  if (ar_item_ < 0 && running && next_read_ < items.size() && reads_open_.size() < size_t(MAX_READS)) {
    const ScriptItem &item = items[next_read_];
    bool go                = false;
    if (item.with_last_beat) {
      const ItemRecord &anchor = records_[size_t(item.after)];
      go = anchor.local_last != NEVER ||
           (last_beat_next && !w_order_.empty() && w_order_.front() == item.after);
      if (go) records_[next_read_].eligible = next;
    } else {
      uint64_t at = anchor_time(item);
      go          = at != NEVER && at + item.delay <= next;
      if (go) records_[next_read_].eligible = at + item.delay;
    }
    if (go) {
      ar_item_ = int(next_read_);
      next_read_++;
    }
  }
  if (ar_item_ >= 0) {
    out.ar_valid = true;
    out.ar       = items[size_t(ar_item_)].ax;
  }
}

bool ScriptEngine::idle() const { return writes_open_.empty() && reads_open_.empty() && w_order_.empty(); }

bool ScriptEngine::done() const {
  const auto &items = script_.items;
  size_t w = next_write_, r = next_read_;
  while (w < items.size() && !items[w].write) w++;
  while (r < items.size() && items[r].write) r++;
  return w >= items.size() && r >= items.size() && aw_item_ < 0 && ar_item_ < 0 && idle();
}

bool ScriptEngine::ready() const {
  const auto &p = script_.ready_pattern;
  return p.empty() || p[size_t((local_ + 1) % p.size())] != 0;
}

}  // namespace hwd
