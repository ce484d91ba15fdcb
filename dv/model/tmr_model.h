// ============================================================================
// tmr_model.h  Voting, verdicts and forward recovery of three cores
// ============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "core_model.h"
#include "hwd_types.h"
#include "ref_model.h"

namespace hwd {

constexpr int MAX_CORES = 3;

// ----------------------------------------------------------------------------
// Bitwise majority
// ----------------------------------------------------------------------------
inline uint64_t majority(uint64_t a, uint64_t b, uint64_t c) { return (a & b) | (a & c) | (b & c); }

CoreOut vote(const CoreOut &a, const CoreOut &b, const CoreOut &c);
bool same_outputs(const CoreOut &a, const CoreOut &b);

struct TcmRequest {
  bool     req   = false;
  bool     we    = false;
  uint16_t addr  = 0;
  uint64_t wdata = 0;
  uint8_t  wstrb = 0;
  bool operator==(const TcmRequest &o) const {
    return req == o.req && we == o.we && addr == o.addr && wdata == o.wdata && wstrb == o.wstrb;
  }
  bool operator!=(const TcmRequest &o) const { return !(*this == o); }
};

TcmRequest tcm_request(const CoreOut &out);
TcmRequest vote(const TcmRequest &a, const TcmRequest &b, const TcmRequest &c);

// Program models, one per core of the build
std::vector<std::unique_ptr<CoreModel>> make_cores(const ProgramConfig &config, int cores);

// ----------------------------------------------------------------------------
// Verdict of one cycle
// ----------------------------------------------------------------------------
enum class Verdict { PASS, MINORITY, NO_MAJORITY };

struct VerdictResult {
  Verdict verdict = Verdict::PASS;
  int     core    = -1;
};

const char *verdict_name(Verdict v);

// Cores whose vector differs from the majority of the three, bit N for core N
uint8_t named_cores(const CoreOut &a, const CoreOut &b, const CoreOut &c);

// Verdict from the names of both comparator copies and the masked or retired
// cores
VerdictResult verdict(uint8_t named0, uint8_t named1, uint8_t excluded);

// ----------------------------------------------------------------------------
// Masks, forward-recovery counts, retirement and the fault count
// ----------------------------------------------------------------------------
enum class TmrAction { NONE, FORWARD, RETIRE, ROLLBACK, FAILSTOP };

const char *action_name(TmrAction a);

struct TmrOutcome {
  TmrAction action  = TmrAction::NONE;
  int       core    = -1;
  // The rollback goes to the checkpoint from before the forward recovery
  bool      to_older = false;
  bool      fence   = false;
  // Fault sources raised in this cycle
  uint64_t  sources = 0;
};

class TmrModel {
 public:
  explicit TmrModel(int cores = 2) : cores_(cores) { reset(); }

  void configure(uint32_t policy);
  void reset();
  int cores() const { return cores_; }

  // One verdict cycle. A recover request from another source, or a reaction
  // of the raised sources taken from regs, joins the verdict's outcome.
  TmrOutcome step(const VerdictResult &v, bool recover_request = false, const RegisterModel *regs = nullptr);

  // Sequence points
  void close_started();
  void exit_started();
  void commit();
  void reset_released();
  void resume();
  void entry_committed();

  uint8_t  masked() const { return mask_; }
  uint8_t  retired() const { return retired_; }
  uint8_t  excluded() const { return uint8_t(mask_ | retired_); }
  bool     pair() const { return retired_ != 0; }
  uint32_t count(int core) const { return count_[size_t(core)]; }
  uint32_t resyncs() const { return resyncs_; }
  uint32_t fault_count() const { return policy_.count(); }
  uint32_t recoveries() const { return policy_.recoveries(); }
  bool     failstop() const { return phase_ == Phase::FAILSTOP; }
  bool     forward_running() const { return phase_ == Phase::RESYNC || phase_ == Phase::RESYNC_RESTORE; }
  uint64_t status() const { return status_; }
  uint32_t core_status() const;

 private:
  enum class Phase { RUN, CLOSE, RESYNC, RESYNC_RESTORE, HOLD, RESTORE, EXIT, MODE_CHANGE, SPLIT, FAILSTOP };

  TmrOutcome rollback(TmrOutcome o);
  void minority(int core, TmrOutcome &o);

  int      cores_;
  Phase    phase_ = Phase::RUN;
  bool     exit_after_ = false;
  uint8_t  mask_ = 0;
  uint8_t  retired_ = 0;
  std::array<uint32_t, MAX_CORES> count_{};
  std::array<uint32_t, MAX_CORES> clean_{};
  std::array<bool, MAX_CORES>     skip_commit_{};
  uint32_t fail_count_   = 4;
  uint32_t clear_epochs_ = 100;
  uint32_t resyncs_ = 0;
  uint64_t status_ = 0;
  FaultPolicyModel policy_;
};

}  // namespace hwd
