// ============================================================================
// merge_model.h  Held bytes seen by reads at the core port
// ============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "bus_script.h"
#include "hwd_types.h"

namespace hwd {

struct SystemBeat {
  uint64_t data = 0;
  uint8_t  resp = RESP_OKAY;
};

struct ReadVerdict {
  std::vector<std::string> errors;
  uint64_t first_bad_cycle = NEVER;
  int definite_bytes = 0;   // bytes with exactly one allowed value
  int either_bytes   = 0;   // bytes that AXI leaves free between two writes
  int either_newest  = 0;   // of those, bytes that carried the newest write
  int held_bytes     = 0;   // bytes that must come from a held write
  int error_beats    = 0;   // beats answered with SLVERR or DECERR
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
// Writes are added in the arrival order of their addresses. A read must see,
// in every byte of its active lanes, the newest write whose last beat reached
// the core port before the read's address and which the system had not yet
// acknowledged when the read reached the buffer (S + 3 cycles later), else
// the system's own byte. Writes whose address came before the read's but
// whose last beat did not, and writes that the system acknowledged before the
// read arrived, may show or not. A write whose address comes after the read's
// is younger than the read and never shows. The response of every beat is
// the system's.
class MergeModel {
 public:
  explicit MergeModel(int skew) : skew_(skew) {}

  size_t add_write(const AxiAx &ax, const std::vector<AxiW> &beats);
  void set_address(size_t write, uint64_t cycle) { writes_[write].address = cycle; }
  void set_last_w(size_t write, uint64_t cycle) { writes_[write].last_w = cycle; }
  void set_acked(size_t write, uint64_t cycle) { writes_[write].acked = cycle; }
  size_t writes() const { return writes_.size(); }

  ReadVerdict check(const AxiAx &ar, uint64_t ar_cycle, const std::vector<SystemBeat> &system,
                    const std::vector<ReadBeat> &core) const;

  // Memory image once every write has landed, error targets left out
  void apply(MemoryImage &memory) const;

 private:
  struct Write {
    AxiAx    ax;
    std::vector<AxiW> beats;
    uint64_t address = NEVER;
    uint64_t last_w  = NEVER;
    uint64_t acked   = NEVER;
  };
  struct ByteWrite {
    size_t  write;
    uint8_t value;
  };
  bool definite(const Write &w, uint64_t ar_cycle) const;

  int skew_;
  std::vector<Write> writes_;
  // Writes of every byte address, oldest first
  std::unordered_map<uint64_t, std::vector<ByteWrite>> bytes_;
};

}  // namespace hwd
