// ============================================================================
// cop_model.cpp  Coprocessor of one core
// ============================================================================

#include "cop_model.h"

#include <cstdio>

namespace hwd {

std::string to_string(const CopRequest &r) {
  char text[96];
  std::snprintf(text, sizeof text, "op 0x%02x tag %u a 0x%016llx b 0x%016llx", r.op, r.tag,
                (unsigned long long)r.src_a, (unsigned long long)r.src_b);
  return text;
}

std::string to_string(const CopResult &r) {
  char text[64];
  std::snprintf(text, sizeof text, "tag %u data 0x%016llx err %d", r.tag, (unsigned long long)r.data, r.err);
  return text;
}

CopModel::CopModel(const std::string &name, const CopConfig &config)
    : name_(name), config_(config), random_(config.seed * 0x636f70 + 1) {
  if (config_.max_latency < 1) config_.max_latency = 1;
}

void CopModel::error(const std::string &text) {
  if (errors_.size() < 16) errors_.push_back(name_ + ": cycle " + std::to_string(cycle_) + ": " + text);
}

void CopModel::reset() {
  pending_.clear();
  stray_.clear();
  out_    = CopPortRsp();
  held_   = false;
  last_   = CopPortReq();
  silent_ = false;
  cycle_  = 0;
  random_ = Random(config_.seed * 0x636f70 + 1);
}

void CopModel::step(const CopPortReq &req) {
  // A presented request stays with the same payload until its handshake.
  if (held_ && (!req.valid || req.req != last_.req))
    error(req.valid ? "request changed before its handshake (" + to_string(last_.req) + " to " +
                          to_string(req.req) + ")"
                    : "request withdrawn before its handshake (" + to_string(last_.req) + ")");

  // Handshakes of this cycle
  if (req.valid && out_.ready) {
    record_.push_back({req.req, cycle_});
    uint64_t latency = 1 + random_.below(uint32_t(config_.max_latency));
    pending_.push_back({cop_function(req.req), cycle_ + latency});
  }
  held_ = req.valid && !out_.ready;
  last_ = req;
  bool taken = out_.rvalid && req.rready;
  if (taken) returned_.push_back(out_.result);
  cycle_++;

  // Next cycle
  out_.ready = random_.chance(config_.ready_chance);
  if (out_.rvalid && !taken) return;
  out_.rvalid = false;
  if (!stray_.empty()) {
    out_.rvalid = true;
    out_.result = stray_.front();
    stray_.pop_front();
    return;
  }
  if (silent_ || !random_.chance(config_.valid_chance)) return;
  std::vector<size_t> due;
  for (size_t k = 0; k < pending_.size(); ++k) {
    if (pending_[k].due <= cycle_) due.push_back(k);
    if (!config_.out_of_order) break;
  }
  if (due.empty()) return;
  size_t pick = due[random_.below(uint32_t(due.size()))];
  out_.rvalid = true;
  out_.result = pending_[pick].result;
  pending_.erase(pending_.begin() + long(pick));
  if (corrupt_ >= 64) out_.result.err = !out_.result.err;
  else if (corrupt_ >= 0) out_.result.data ^= 1ull << corrupt_;
  corrupt_ = -1;
}

}  // namespace hwd
