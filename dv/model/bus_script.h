// ============================================================================
// bus_script.h  Scripted AXI traffic of one core
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "hwd_types.h"

namespace hwd {

// ----------------------------------------------------------------------------
// Script
// ----------------------------------------------------------------------------
enum class Anchor : uint8_t {
  START,    // first running cycle after the reset
  ADDRESS,  // address handshake of the anchor item
  LAST_W,   // last W handshake of the anchor write
  LAST_R,   // last R handshake of the anchor read
  RESPONSE  // B handshake of the anchor write
};

struct ScriptItem {
  bool     write = false;
  AxiAx    ax;
  std::vector<AxiW> beats;
  int      after  = -1;
  Anchor   anchor = Anchor::START;
  uint32_t delay  = 0;
  // A read presented in the cycle in which the last W beat of its anchor
  // write is first presented, which gives a distance of 0 when WREADY is high
  bool     with_last_beat = false;
};

struct BusScript {
  std::vector<ScriptItem> items;
  // RREADY and BREADY by the core's own cycle count, empty for always ready
  std::vector<uint8_t> ready_pattern;
};

// ----------------------------------------------------------------------------
// Records, in harness cycles
// ----------------------------------------------------------------------------
constexpr uint64_t NEVER = ~0ull;

struct ReadBeat {
  uint64_t cycle;
  uint64_t data;
  uint8_t  resp;
  bool     last;
};

struct ItemRecord {
  uint64_t eligible = NEVER;   // core-local time
  uint64_t address  = NEVER;
  uint64_t last_w   = NEVER;
  uint64_t response = NEVER;
  uint8_t  b_resp   = 0;
  std::vector<ReadBeat> r;
  // Core-local times of the anchors
  uint64_t local_address = NEVER;
  uint64_t local_last    = NEVER;
  uint64_t local_response = NEVER;
};

// ----------------------------------------------------------------------------
// Engine, stepped by the core model
// ----------------------------------------------------------------------------
class ScriptEngine {
 public:
  explicit ScriptEngine(const BusScript &script) : script_(script) { reset(); }

  void reset();
  // Handshakes of the cycle, with the outputs that were presented in it
  void handshakes(const CoreOut &out, const CoreIn &in, uint64_t cycle);
  // Outputs of the next cycle, new addresses only while running
  void present(CoreOut &out, bool running);
  bool idle() const;
  bool done() const;
  bool ready() const;

  const std::vector<ItemRecord> &records() const { return records_; }
  const BusScript &script() const { return script_; }
  std::vector<std::string> errors;

 private:
  uint64_t anchor_time(const ScriptItem &item) const;

  const BusScript &script_;
  std::vector<ItemRecord> records_;
  uint64_t local_ = 0;
  size_t next_write_ = 0;
  size_t next_read_  = 0;
  int    aw_item_ = -1;
  int    ar_item_ = -1;
  std::deque<int> w_order_;
  int    w_beat_ = 0;
  std::vector<int> writes_open_;
  std::vector<int> reads_open_;
};

}  // namespace hwd
