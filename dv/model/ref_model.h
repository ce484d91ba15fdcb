// ============================================================================
// ref_model.h  Transaction-level reference model of the subsystem
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "hwd_types.h"

namespace hwd {

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
namespace reg {
constexpr uint32_t ID              = 0x000;
constexpr uint32_t VERSION         = 0x004;
constexpr uint32_t CTRL            = 0x008;
constexpr uint32_t STATUS          = 0x00c;
constexpr uint32_t SKEW            = 0x010;
constexpr uint32_t EPOCH_TIMER     = 0x014;
constexpr uint32_t FAULT_POLICY    = 0x018;
constexpr uint32_t CBUF_HW         = 0x01c;
constexpr uint32_t UNDO_HW         = 0x020;
constexpr uint32_t SELFTEST_PERIOD = 0x024;
constexpr uint32_t LOCK            = 0x028;
constexpr uint32_t CONFIG          = 0x02c;
constexpr uint32_t CORE_STATUS     = 0x030;
constexpr uint32_t REGION_BASE     = 0x040;
constexpr uint32_t REGION_LIMIT    = 0x060;
constexpr uint32_t REGION_EN       = 0x080;
constexpr uint32_t FCU_REACT       = 0x100;
constexpr uint32_t FCU_INJECT_LO   = 0x120;
constexpr uint32_t FCU_INJECT_HI   = 0x124;
constexpr uint32_t FCU_STATUS_LO   = 0x128;
constexpr uint32_t FCU_STATUS_HI   = 0x12c;
constexpr uint32_t FCU_FIRST       = 0x130;
constexpr uint32_t EPOCH_COUNT     = 0x140;
constexpr uint32_t STALL_CYCLES    = 0x144;
constexpr uint32_t CLOSE_COUNT     = 0x148;
constexpr uint32_t SELFTEST_COUNT  = 0x15c;
constexpr uint32_t RECOVERY_COUNT  = 0x160;
constexpr uint32_t RESYNC_COUNT    = 0x164;
constexpr uint32_t WDT_CTRL        = 0x180;
constexpr uint32_t WDT_WINDOW_MIN  = 0x184;
constexpr uint32_t WDT_WINDOW_MAX  = 0x188;
constexpr uint32_t WDT_KICK        = 0x18c;
constexpr uint32_t CLKMON_CTRL     = 0x190;
constexpr uint32_t CLKMON_WINDOW   = 0x194;
constexpr uint32_t CLKMON_LOW      = 0x198;
constexpr uint32_t CLKMON_HIGH     = 0x19c;
constexpr uint32_t CLKMON_COUNT    = 0x1a0;

constexpr uint32_t CTRL_CLOSE_REQ    = 1u << 0;
constexpr uint32_t CTRL_SCRUB_EN     = 1u << 1;
constexpr uint32_t CTRL_SPLIT_REQ    = 1u << 2;
constexpr uint32_t CTRL_LOCK_SRC     = 1u << 3;
constexpr uint32_t CTRL_SELFTEST_REQ = 1u << 4;

constexpr uint32_t STATUS_MODE       = 1u << 0;
constexpr uint32_t STATUS_FAILSTOP   = 1u << 1;
constexpr uint32_t STATUS_FENCE_OPEN = 1u << 2;

constexpr uint32_t CORE_STATUS_MASK_SHIFT    = 0;
constexpr uint32_t CORE_STATUS_RETIRED_SHIFT = 4;
constexpr uint32_t CORE_STATUS_COUNT_SHIFT   = 8;
constexpr uint32_t CORE_STATUS_COUNT_STRIDE  = 4;
}  // namespace reg

enum Reaction : uint8_t { REACT_LOG = 0, REACT_IRQ = 1, REACT_NMI = 2, REACT_RECOVER = 3, REACT_FAILSTOP = 4 };

enum Source : int {
  SRC_CMP0 = 0, SRC_CMP1, SRC_SELFTEST, SRC_FENCE, SRC_RSQ, SRC_TCM_CE, SRC_TCM_UE, SRC_UNDO_UE,
  SRC_CKPT_CE, SRC_CKPT_UE, SRC_CBUF_CE, SRC_CBUF_UE, SRC_PORT_CHK, SRC_DRAIN, SRC_REPLAY,
  SRC_SYS_WERR, SRC_REG, SRC_WDT, SRC_CLKMON, SRC_REF_RST, SRC_REF_STOP, SRC_TCM_RD, SRC_REG_CE, SRC_TCM_REQ,
  SRC_MINOR0, SRC_MINOR1, SRC_MINOR2, SRC_RETIRE0, SRC_RETIRE1, SRC_RETIRE2,
  SRC_EXT0 = 32
};

// Sources 24 to 29 have names and reactions only with three cores
const char *source_name(int source, int cores = 2);
Reaction default_reaction(int source, int cores = 2);

struct ApbResult {
  bool     checked = true;   // false where the value is not predicted
  uint32_t data    = 0;
  uint32_t mask    = 0xffffffff;
  bool     slverr  = false;
};

// ----------------------------------------------------------------------------
// Register double storage
// ----------------------------------------------------------------------------
// The two copies of each stored field, numbered as in the register block
// (fields of safe_cfg_t, then the fault unit's select and injection copies),
// with the upsets each copy holds. A copy whose parity alone fails is
// reloaded from the other and gives one correctable report. Any other
// difference is an error until the field is written or the block is reset.
class RegisterCopies {
 public:
  static constexpr int FIELDS       = 23;
  static constexpr int FIELD_SELECT = 21;
  static constexpr int FIELD_GATE   = 22;

  void reset();
  static int width(int field);
  // Index -1 is the copy's parity bit. Returns false for a bit that does not exist.
  bool upset(int copy, int field, int index);
  // An accepted write of a register reloads both copies of its fields
  void written(uint32_t addr);
  // Repairs what parity resolves and returns the number of repaired fields
  int settle();
  bool error() const;
  // Bits of a field that one copy holds inverted
  const std::set<int> &flips(int copy, int field) const { return copies_[size_t(field)][size_t(copy)].flips; }
  // Register and bit that show a field bit, false for the fault unit's copies
  static bool locate(int field, int index, uint32_t &addr, int &bit);

 private:
  struct Copy {
    std::set<int> flips;
    bool          parity_off = false;
  };
  std::array<std::array<Copy, 2>, FIELDS> copies_;
};

class RegisterModel {
 public:
  explicit RegisterModel(int cores = 2) : cores_(cores) { reset(); }
  void reset();
  int cores() const { return cores_; }

  // Expected outcome of an access, and the state update of a write
  ApbResult read(uint32_t addr) const;
  ApbResult write(uint32_t addr, uint32_t data, uint8_t strb);

  uint32_t value(uint32_t addr) const;
  Reaction reaction(int source) const;
  bool injected(int source) const;
  bool in_ni_region(uint64_t addr) const;
  bool ref_in_reset = false;
  RegisterCopies copies;

 private:
  struct Field {
    uint32_t mask;       // bits that hold state
    uint32_t reset;
    char     lock;       // 0, 'L' (LOCK.CFG) or 'F' (LOCK.FCU)
    bool     ref_domain;
  };
  const Field *find(uint32_t addr) const;
  std::map<uint32_t, Field> fields_;
  std::map<uint32_t, uint32_t> values_;
  uint32_t lock_ = 0;
  int cores_ = 2;
};

// ----------------------------------------------------------------------------
// Two stored copies of one safety field, each with its own parity
// ----------------------------------------------------------------------------
// A flip makes the copies differ. The copy whose parity fails is reloaded
// from the other and REG_CE is raised once. With both parities good or both
// bad the difference stays, and REG is raised until the field is written or
// the block is reset. Index -1 flips the parity of a copy.
enum class CopyState { EQUAL, CORRECTED, UNRESOLVED };

class RegCopyModel {
 public:
  void flip(int copy, int index);
  void write() { reset(); }
  void reset();
  // Settles the copies after the flips so far, returning the outcome
  CopyState settle();
  bool differ() const { return flipped_[0] != flipped_[1]; }

 private:
  bool parity_bad(int copy) const;
  std::array<std::set<int>, 2> flipped_;
  std::array<bool, 2> parity_flip_{false, false};
};

// ----------------------------------------------------------------------------
// Release checker: what may leave on system port 0, and when
// ----------------------------------------------------------------------------
struct WriteRecord {
  AxiAx ax;
  std::vector<AxiW> beats;
  uint64_t epoch = 0;
  uint64_t cycle = 0;
  bool ni = false;
  bool discarded = false;
};

class ReleaseChecker {
 public:
  void core_aw(int core, const AxiAx &ax, uint64_t cycle, bool ni);
  void core_w(int core, const AxiW &w);
  void core_ar(int core, const AxiAx &ax, uint64_t cycle);
  void commit() { commits_++; }
  // Marks the open epoch dropped, and with pad lines both cores' records up
  void discard(bool pad = true);
  void mismatch(uint64_t cycle) {
    if (!mismatch_seen_) first_mismatch_ = cycle;
    mismatch_seen_ = true;
  }
  void failstop() { failstop_ = true; }
  void reset();
  // Drops the records of both cores, the commit count stays
  void resync();

  void sys_aw(const AxiAx &ax, uint64_t cycle);
  void sys_w(const AxiW &w, uint64_t cycle);
  void sys_ar(const AxiAx &ax, uint64_t cycle);
  void sys_r_last(uint8_t id) { windows_busy_ &= uint8_t(~(1u << (id & 7))); }

  // Every committed write left exactly once
  void final_check();
  // Committed writes that have not yet left completely
  size_t unreleased() const;

  uint64_t commits() const { return commits_; }
  uint64_t released() const { return released_; }
  uint64_t zero_strobe_beats() const { return zero_strobe_beats_; }
  const std::vector<std::string> &errors() const { return errors_; }

 private:
  bool identical(size_t index) const;
  void error(uint64_t cycle, const std::string &text);

  std::array<std::vector<WriteRecord>, 2> writes_;
  std::array<std::vector<AxiAx>, 2> reads_;
  std::array<std::vector<bool>, 2> read_dropped_;
  std::array<size_t, 2> w_index_{0, 0};
  size_t next_write_ = 0;
  size_t next_read_  = 0;
  uint8_t windows_busy_ = 0;
  bool   sys_w_active_ = false;
  size_t sys_w_record_ = 0;
  size_t sys_w_beat_   = 0;
  std::deque<size_t> sys_aw_pending_;
  std::deque<AxiW> sys_w_early_;
  void sys_beat(const AxiW &w, uint64_t cycle);
  uint64_t commits_ = 0;
  uint64_t released_ = 0;
  uint64_t zero_strobe_beats_ = 0;
  bool mismatch_seen_ = false;
  uint64_t first_mismatch_ = 0;
  bool failstop_ = false;
  std::vector<std::string> errors_;
};

// ----------------------------------------------------------------------------
// Request lines to the cores
// ----------------------------------------------------------------------------
struct LineSample {
  bool rst_n     = false;
  bool discard   = false;
  bool commit    = false;
  bool resume    = false;
  bool split_req = false;
  // Core 0 AW or AR handshake inside an enabled non-idempotent region
  bool ni_taken  = false;
  int  lock_src  = 0;
  std::array<uint64_t, 2> irq_in{0, 0};
  std::array<bool, 2>     dbg_in{false, false};
  std::array<uint64_t, 2> irq_out{0, 0};
  std::array<bool, 2>     dbg_out{false, false};
  std::array<bool, 2>     hold_out{false, false};
  // Non-idempotent address handshake on system port 0
  bool ni_sent   = false;
};

struct RequestLines {
  uint64_t irq  = 0;
  bool     dbg  = false;
  bool     hold = false;
  bool operator==(const RequestLines &o) const { return irq == o.irq && dbg == o.dbg && hold == o.hold; }
  bool operator!=(const RequestLines &o) const { return !(*this == o); }
};

class LineChecker {
 public:
  void set_skew(int skew) { skew_ = skew; }
  void sample(const LineSample &s, uint64_t cycle);
  bool holdoff() const { return holdoff_; }
  uint64_t holdoffs() const { return holdoffs_; }
  bool split() const { return mode_ == Mode::SPLIT; }
  int lock_source() const { return source_; }
  uint64_t clear_windows() const { return clear_windows_; }
  const std::vector<std::string> &errors() const { return errors_; }

 private:
  enum class Mode { LOCK, EXIT, CLEAR, SPLIT, ENTRY };

  void error(uint64_t cycle, const std::string &text);
  void check(uint64_t cycle, int core, const RequestLines &seen, const RequestLines &want, const char *row);

  // Hold-off: required high, free to fall, or low
  enum class Hold { LOW, HELD, FREE };
  void hold_step(const LineSample &s, uint64_t cycle);

  int      skew_ = 0;
  uint64_t since_reset_ = 0;
  bool     holdoff_ = false;
  Hold     hold_ = Hold::LOW;
  bool     slot_held_ = false;
  bool     awaiting_ = false;
  bool     resumed_ = false;
  uint64_t repeat_cycle_ = 0;
  uint64_t holdoffs_ = 0;
  Mode     mode_ = Mode::LOCK;
  int      source_ = 0;
  int      entry_source_ = 0;
  bool     entry_committed_ = false;
  uint64_t last_commit_ = 0;
  uint64_t clear_start_ = 0;
  uint64_t clear_windows_ = 0;
  // Lock-source lines low in any cycle since the last commit
  uint64_t fallen_irq_ = 0;
  bool     fallen_dbg_ = false;
  uint64_t recent_irq_ = 0;
  bool     recent_dbg_ = false;
  std::deque<RequestLines> core0_;
  std::vector<std::string> errors_;
};

// ----------------------------------------------------------------------------
// Fault unit reactions
// ----------------------------------------------------------------------------
struct FaultOutcome {
  bool irq = false;
  bool nmi = false;
  bool failstop = false;
  bool recover = false;
};

FaultOutcome expected_outcome(const RegisterModel &regs, uint64_t status);

// ----------------------------------------------------------------------------
// Fault count and the recover requests that end in fail-stop
// ----------------------------------------------------------------------------
class FaultPolicyModel {
 public:
  // Fields of a FAULT_POLICY value
  void configure(uint32_t policy);
  void reset();
  // A recover reaction that is not joined to a recovery in progress. Returns
  // true for a recovery, false for fail-stop.
  bool recover(bool lock_mode);
  // A committed epoch, a mode change's commit included
  void commit();
  uint32_t count() const { return count_; }
  uint32_t recoveries() const { return recoveries_; }
  bool failstop() const { return failstop_; }
  // True when the next recover request in lock mode would end in fail-stop
  bool at_limit() const { return count_ + 1 >= fail_count_; }

 private:
  uint32_t fail_count_   = 4;
  uint32_t clear_epochs_ = 100;
  uint32_t count_        = 0;
  uint32_t clean_        = 0;
  uint32_t recoveries_   = 0;
  bool     failstop_     = false;
};

// ----------------------------------------------------------------------------
// Coprocessor checker: each core's requests reach its own coprocessor and
// the coprocessor's results reach the core, unchanged and in order
// ----------------------------------------------------------------------------
class CopChecker {
 public:
  // Block reset, and the reset of core N with its coprocessor: everything
  // in flight is lost
  void reset();
  void core_reset(int core);

  // Handshakes on both sides of the block, with the values on the ports
  void core_request(int core, const CopRequest &request, uint64_t cycle);
  void cop_request(int core, const CopRequest &request, uint64_t cycle);
  void cop_result(int core, const CopResult &result, uint64_t cycle);
  void core_result(int core, const CopResult &result, uint64_t cycle);
  // The request that the core model made, which its result must answer
  void core_issue(int core, const CopRequest &request, uint64_t cycle);
  // A test that corrupts a coprocessor's result counts wrong results
  // instead of failing on them
  void expect_wrong_results(bool expect) { expect_wrong_ = expect; }

  // Every request that a core made reached its coprocessor and every
  // result came back to it
  void final_check(uint64_t cycle);
  uint64_t requests() const { return requests_; }
  uint64_t results() const { return results_; }
  // Operations that cores were owed when they were reset
  uint64_t lost() const { return lost_; }
  uint64_t wrong() const { return wrong_; }
  const std::vector<std::string> &errors() const { return errors_; }

 private:
  template <typename T>
  struct Timed {
    T        value;
    uint64_t cycle;
  };
  void error(uint64_t cycle, const std::string &text);

  std::array<std::deque<Timed<CopRequest>>, 3> to_cop_;
  std::array<std::deque<Timed<CopResult>>, 3> to_core_;
  std::array<std::map<uint8_t, CopRequest>, 3> owed_;
  bool     expect_wrong_ = false;
  uint64_t requests_ = 0, results_ = 0, lost_ = 0, wrong_ = 0;
  std::vector<std::string> errors_;
};

}  // namespace hwd
