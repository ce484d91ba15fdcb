// ============================================================================
// ckpt_model.h  Checkpoint store buffers and fault outcomes
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "ref_model.h"

namespace hwd {

// Sources of the checkpoint store's control and capture checks
constexpr int SRC_CKPT_CTL = 30;
constexpr int SRC_CKPT_CAP = 31;

namespace reg {
constexpr uint32_t STATUS_ACTIVE_CKPT = 1u << 3;
constexpr int      STATUS_WORDS_SHIFT = 16;
constexpr uint32_t STATUS_WORDS_MASK  = 0x1ff;
}  // namespace reg

// ----------------------------------------------------------------------------
// Two buffers, one active
// ----------------------------------------------------------------------------
// The capture core's save words fill the inactive buffer, a commit makes it
// active and an abort leaves the older buffer active. Every restore must
// stream the active buffer.
class CheckpointStore {
 public:
  enum class Outcome { COMMIT, ROLLBACK, REPEAT, FAILSTOP };

  void save_word(uint64_t data) {
    if (capture_.size() >= STATE_WORDS) capture_.clear();
    capture_.push_back(data);
  }
  // A save stream that ends short is not a capture
  void stream_idle() {
    if (capture_.size() < STATE_WORDS) capture_.clear();
  }
  void commit() {
    active_ ^= 1;
    buffers_[active_] = capture_;
    capture_.clear();
    retried_ = false;
  }
  void abort() {
    capture_.clear();
    retried_ = false;
  }

  int active() const { return active_; }
  size_t active_words() const { return buffers_[active_].size(); }
  const std::vector<uint64_t> &checkpoint() const { return buffers_[active_]; }
  const std::vector<uint64_t> &capture() const { return capture_; }

  // A capture fault rolls an epoch close back to the older buffer. At a lock
  // entry the capture is repeated once, and the second fault is fail-stop.
  Outcome capture_fault(bool lock_entry) {
    capture_.clear();
    if (!lock_entry) return Outcome::ROLLBACK;
    if (retried_) return Outcome::FAILSTOP;
    retried_ = true;
    return Outcome::REPEAT;
  }

  // A restore that meets an uncorrectable word, a count difference or a
  // control difference never resumes, whatever the reactions of sources 9
  // and 30.
  static Outcome restore_fault(Reaction) { return Outcome::FAILSTOP; }
  static Outcome control_fault(Reaction) { return Outcome::FAILSTOP; }

 private:
  std::array<std::vector<uint64_t>, 2> buffers_;
  std::vector<uint64_t> capture_;
  int  active_  = 0;
  bool retried_ = false;
};

inline const char *outcome_name(CheckpointStore::Outcome o) {
  switch (o) {
    case CheckpointStore::Outcome::COMMIT: return "commit";
    case CheckpointStore::Outcome::ROLLBACK: return "rollback";
    case CheckpointStore::Outcome::REPEAT: return "repeated capture";
    case CheckpointStore::Outcome::FAILSTOP: return "fail-stop";
  }
  return "?";
}

}  // namespace hwd
