// ============================================================================
// tcm_image.h  Stored TCM code words, undo log and fault sources
// ============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <utility>
#include <vector>

#include "ref_model.h"
#include "secded.h"

namespace hwd {

struct TcmCode {
  uint64_t data  = 0;
  uint8_t  check = 0;
  bool operator==(const TcmCode &o) const { return data == o.data && check == o.check; }
  bool operator!=(const TcmCode &o) const { return !(*this == o); }
};

inline TcmCode tcm_clean(uint64_t data, uint16_t word) { return {data, secded_check(data, word)}; }

struct TcmRead {
  uint64_t data  = 0;
  bool     error = false;
};

// ----------------------------------------------------------------------------
// Word image of the array in lock mode
// ----------------------------------------------------------------------------
// Every word reads as cleared after the initialization. A core read that
// corrects a single-bit error raises TCM_CE and repairs the word, and an
// uncorrectable word gives the error flag and TCM_RD. The undo log keeps
// the raw code word of the first write to each word in the epoch, and the
// replay writes it back unchanged and raises nothing for it.
class TcmImage {
 public:
  TcmCode word(uint16_t address) const {
    auto it = words_.find(address);
    return it == words_.end() ? tcm_clean(0, address) : it->second;
  }

  void flip(uint16_t address, uint64_t data_mask, uint8_t check_mask) {
    TcmCode c = word(address);
    words_[address] = {c.data ^ data_mask, uint8_t(c.check ^ check_mask)};
  }

  TcmRead read(uint16_t address) {
    TcmCode c     = word(address);
    uint64_t data = c.data;
    switch (secded_decode(data, c.check, address)) {
      case SecdedResult::CLEAN: return {data, false};
      case SecdedResult::DATA_BIT:
      case SecdedResult::CHECK_BIT:
        raise(SRC_TCM_CE);
        words_[address] = tcm_clean(data, address);
        return {data, false};
      default:
        raise(SRC_TCM_RD);
        return {c.data, true};
    }
  }

  void write(uint16_t address, uint64_t data, uint8_t strb) {
    TcmCode old = word(address);
    if (logged_.insert(address).second) undo_.push_back({address, old});
    uint64_t mask = strobe_mask(strb);
    if (strb == 0xff) {
      words_[address] = tcm_clean(data, address);
      return;
    }
    uint64_t corrected = old.data;
    SecdedResult result = secded_decode(corrected, old.check, address);
    uint64_t merged     = (corrected & ~mask) | (data & mask);
    if (result == SecdedResult::DOUBLE) {
      raise(SRC_TCM_UE);
      words_[address] = {merged, uint8_t(secded_check(merged, address) ^ 0x03)};
      return;
    }
    if (result != SecdedResult::CLEAN) raise(SRC_TCM_CE);
    words_[address] = tcm_clean(merged, address);
  }

  void commit() {
    undo_.clear();
    logged_.clear();
  }

  void recover() {
    for (auto it = undo_.rbegin(); it != undo_.rend(); ++it) words_[it->first] = it->second;
    commit();
  }

  uint64_t sources() const { return sources_; }
  void clear_sources() { sources_ = 0; }
  size_t undo_entries() const { return undo_.size(); }

 private:
  void raise(int source) { sources_ |= 1ull << source; }

  std::map<uint16_t, TcmCode> words_;
  std::vector<std::pair<uint16_t, TcmCode>> undo_;
  std::set<uint16_t> logged_;
  uint64_t sources_ = 0;
};

}  // namespace hwd
