// ============================================================================
// core_model.h  Seeded program model of one core
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "bus_script.h"
#include "hwd_types.h"

namespace hwd {

// TCM words of a program that sets no footprint of its own, from --footprint
extern uint32_t default_footprint;
// Footprint of the tests that fill the undo log with the footprint writes or
// take the words from 2,048 up as free
constexpr uint32_t LARGE_FOOTPRINT = 2048;

// ----------------------------------------------------------------------------
// Program profile, identical for both cores
// ----------------------------------------------------------------------------
struct ProgramConfig {
  uint64_t seed = 1;
  uint32_t ops  = 20000;

  // Operation mix in parts per thousand, the rest are register operations
  uint32_t load_pm   = 300;
  uint32_t store_pm  = 150;
  uint32_t device_pm = 10;
  uint32_t ni_pm     = 0;
  uint32_t bload_pm  = 0;
  uint32_t bstore_pm = 0;
  uint32_t flush_pm  = 0;
  uint32_t error_pm  = 0;

  // Of loads and stores, sixteenths to the TCM and, of those, to the hot set
  uint32_t tcm_16ths = 14;
  uint32_t hot_16ths = 15;
  uint32_t hot_words  = 256;
  uint32_t cold_words = default_footprint;

  uint64_t load_span  = 0x10000;
  uint64_t store_span = 0x4000;

  // One AXI ID for every access
  bool     single_id = false;
  // Random R and B ready from the core
  bool     backpressure = false;
  // R, B and restore ready dropped from the core's own generator, per thousand
  uint32_t ready_drop_pm = 0;
  // TCM words read back after the last operation, the interrupt words included
  bool     readback = true;
  // Every TCM word of the footprint written before the first operation
  bool     init_tcm = true;
  // Debug handler words in the footprint and the read-back
  bool     debug_words = false;
  // Burst stores drop random byte lanes, keeping at least one per beat
  bool     sparse_strobes = false;
  // Narrow INCR bursts of several beats among burst loads and stores
  bool     narrow_bursts = false;
  // Coprocessor operations per thousand, none unless a test asks
  uint32_t cop_pm = 0;
  // Of those, eighths that use the operation code with the error flag
  uint32_t cop_fail_8ths = 1;
  // AXI traffic from a script in place of the program's own, which then runs
  // register operations only
  std::shared_ptr<const BusScript> script;
};

constexpr uint32_t IRQ_TCM_BASE   = 4096;
constexpr uint64_t IRQ_MAGIC      = 0x1a2b3c4d00000000ull;
// The debug handler writes two words after the interrupt words, holding the
// number of its earlier runs so that a second run shows in the image.
constexpr uint32_t DEBUG_TCM_BASE = IRQ_TCM_BASE + NUM_IRQ;
constexpr int      DEBUG_WORDS    = 2;
constexpr uint64_t DEBUG_MAGIC    = 0x0dbe90dd00000000ull;

struct LoadRecord {
  uint64_t pc;
  uint64_t addr;
  uint64_t value;
  uint8_t  resp;
};

// ----------------------------------------------------------------------------
// Core program model
// ----------------------------------------------------------------------------
class CoreModel {
 public:
  explicit CoreModel(const ProgramConfig &config);

  const CoreOut &out() const { return out_; }
  void step(const CoreIn &in);

  uint64_t state(int word) const { return state_[word]; }
  void flip_state(int word, int bit);

  uint64_t pc() const { return state_[PC]; }
  // Address of the burst whose beats are being sent, if any
  const AxiAx *active_write() const { return w_active_ ? &w_ax_ : nullptr; }
  bool finished() const;
  bool halted() const { return mode_ == Mode::HALTED; }
  bool in_reset() const { return in_reset_; }
  bool in_handler() const { return state_[IRQ_ACTIVE] != 0; }
  uint64_t debug_count() const { return state_[DEBUG] >> 16; }
  bool idle_bus() const;
  uint64_t cycles() const { return cycles_; }
  uint64_t run_cycles() const { return run_cycles_; }
  uint64_t stall_cycles() const { return stall_cycles_; }
  uint32_t readback_words() const;
  // Tags whose coprocessor result is owed, and requests made since reset
  // The words are scratch words in a program without coprocessor operations.
  uint8_t cop_outstanding() const { return config_.cop_pm ? uint8_t(state_[COP_CTRL] >> 32) : 0; }
  uint64_t cop_issued() const { return cop_issued_; }

  const std::vector<LoadRecord> &loads() const { return loads_; }
  // First address and response of every completed write
  const std::vector<std::pair<uint64_t, uint8_t>> &write_responses() const { return write_responses_; }
  const std::vector<std::string> &errors() const { return errors_; }
  const ScriptEngine *script_engine() const { return engine_.get(); }

  // Architectural state layout
  enum : int {
    REGS        = 0,
    PC          = 32,
    SYS_PTR     = 33,
    IRQ_PREV    = 34,
    IRQ_ACTIVE  = 35,
    IRQ_COUNT   = 36,
    WR_SEQ      = 37,
    BL_ISSUED   = 38,
    BL_DONE     = 39,
    BL_ACC      = 40,
    GATHER      = 41,
    DEBUG       = 60,
    QUEUE_CTRL  = 61,
    QUEUE       = 62,
    QUEUE_DEPTH = 4,
    ENTRY_WORDS = 20,
    SCRATCH     = QUEUE + QUEUE_DEPTH * ENTRY_WORDS,
    // Taken from the top of the scratch words when coprocessor operations
    // are enabled: issue count, tag masks and error flags, then one result
    // word per tag
    COP_CTRL    = STATE_WORDS - 1 - COP_TAGS,
    COP_RESULT  = STATE_WORDS - COP_TAGS,
  };
  // Value of IRQ_ACTIVE while the debug handler runs
  static constexpr uint64_t DEBUG_ACTIVE = NUM_IRQ + 1;

 private:
  enum class Mode { RUN, HALTING, HALTED };

  enum class Kind {
    REG, TLOAD, TSTORE, SLOAD, SSTORE, DLOAD, DSTORE, NLOAD, NSTORE,
    BLOAD, BSTORE, FLUSH, IRQ, DONE, COP
  };

  struct Op {
    Kind     kind = Kind::REG;
    int      rd = 0, rs1 = 0, rs2 = 0;
    uint64_t imm  = 0;
    uint64_t addr = 0;
    uint8_t  strb = 0xff;
    AxiAx    ax;
    int      bursts = 1;
  };

  struct Outstanding {
    uint8_t  id;
    uint64_t first, last;
    int      beats, received;
    int      index;
  };

  // Program
  Op decode(uint64_t pc) const;
  AxiAx bload_burst(const Op &op, int index) const;
  void reset_state();
  int scratch_words() const;
  CopRequest cop_request(const Op &op) const;

  // Store queue held in the architectural state
  bool gather_valid() const;
  uint64_t gather_addr() const;
  int gather_count() const;
  int queue_count() const;
  int queue_head() const;
  AxiAx entry_ax(int slot) const;
  void entry_beat(int slot, int beat, uint64_t &data, uint8_t &strb) const;
  bool push_entry(const AxiAx &ax, const uint64_t *data, const uint8_t *strb);
  bool flush_gather();
  void pop_entry();
  bool write_pending_overlap(uint64_t first, uint64_t last) const;

  // Cycle
  void handle_responses(const CoreIn &in);
  void apply_hold(const CoreIn &in);
  void execute(const CoreIn &in);
  void compute_out(const CoreIn &in);
  bool op_bus_busy() const;
  uint8_t next_id(const Op &op);
  void retire(uint64_t value_for_rd, const Op &op);
  void record_load(uint64_t addr, uint64_t value, uint8_t resp);
  void error(const std::string &text);

  ProgramConfig config_;
  std::unique_ptr<ScriptEngine> engine_;
  std::array<uint64_t, STATE_WORDS> state_{};
  std::array<uint64_t, STATE_WORDS> restore_buffer_{};
  CoreOut out_;

  // Micro-architectural state, empty at every halt
  Mode mode_ = Mode::RUN;
  bool in_reset_ = true;
  bool presented_ = false;      // AR or TCM request of the current op on the port
  bool tcm_read_pending_ = false;
  Op   tcm_read_op_;
  bool aw_presented_ = false;
  bool w_active_ = false;
  int  w_beat_ = 0;
  AxiAx w_ax_;
  std::deque<Outstanding> writes_;
  std::deque<Outstanding> reads_;
  bool load_waiting_ = false;
  Op   load_op_;
  bool saving_ = false, save_done_ = false;
  int  save_index_ = 0;
  int  restore_count_ = 0;
  uint64_t cycles_ = 0, run_cycles_ = 0, stall_cycles_ = 0;
  uint64_t since_reset_ = 0;
  uint64_t ready_state_ = 0;
  uint64_t cop_issued_ = 0;

  std::vector<LoadRecord> loads_;
  std::vector<std::pair<uint64_t, uint8_t>> write_responses_;
  std::vector<std::string> errors_;
};

}  // namespace hwd
