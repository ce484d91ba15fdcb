// ============================================================================
// tmr_model.cpp  Voting, verdicts and forward recovery of three cores
// ============================================================================

#include "tmr_model.h"

namespace hwd {

// ----------------------------------------------------------------------------
// Bitwise majority
// ----------------------------------------------------------------------------
namespace {

template <typename T>
T vote_field(T a, T b, T c) {
  return T(majority(uint64_t(a), uint64_t(b), uint64_t(c)));
}

bool vote_bit(bool a, bool b, bool c) { return (a && b) || (a && c) || (b && c); }

AxiAx vote_ax(const AxiAx &a, const AxiAx &b, const AxiAx &c) {
  AxiAx v;
  v.id    = vote_field(a.id, b.id, c.id);
  v.addr  = vote_field(a.addr, b.addr, c.addr);
  v.len   = vote_field(a.len, b.len, c.len);
  v.size  = vote_field(a.size, b.size, c.size);
  v.burst = vote_field(a.burst, b.burst, c.burst);
  v.lock  = vote_field(a.lock, b.lock, c.lock);
  v.cache = vote_field(a.cache, b.cache, c.cache);
  v.prot  = vote_field(a.prot, b.prot, c.prot);
  v.qos   = vote_field(a.qos, b.qos, c.qos);
  return v;
}

int ones(uint8_t bits) {
  int n = 0;
  for (; bits; bits &= uint8_t(bits - 1)) n++;
  return n;
}

int lowest(uint8_t bits) {
  for (int n = 0; n < 8; ++n)
    if (bits >> n & 1) return n;
  return -1;
}

}  // namespace

CoreOut vote(const CoreOut &a, const CoreOut &b, const CoreOut &c) {
  CoreOut v;
  v.aw         = vote_ax(a.aw, b.aw, c.aw);
  v.aw_valid   = vote_bit(a.aw_valid, b.aw_valid, c.aw_valid);
  v.w.data     = vote_field(a.w.data, b.w.data, c.w.data);
  v.w.strb     = vote_field(a.w.strb, b.w.strb, c.w.strb);
  v.w.last     = vote_bit(a.w.last, b.w.last, c.w.last);
  v.w_valid    = vote_bit(a.w_valid, b.w_valid, c.w_valid);
  v.b_ready    = vote_bit(a.b_ready, b.b_ready, c.b_ready);
  v.ar         = vote_ax(a.ar, b.ar, c.ar);
  v.ar_valid   = vote_bit(a.ar_valid, b.ar_valid, c.ar_valid);
  v.r_ready    = vote_bit(a.r_ready, b.r_ready, c.r_ready);
  v.tcm_req    = vote_bit(a.tcm_req, b.tcm_req, c.tcm_req);
  v.tcm_we     = vote_bit(a.tcm_we, b.tcm_we, c.tcm_we);
  v.tcm_addr   = vote_field(a.tcm_addr, b.tcm_addr, c.tcm_addr);
  v.tcm_wdata  = vote_field(a.tcm_wdata, b.tcm_wdata, c.tcm_wdata);
  v.tcm_wstrb  = vote_field(a.tcm_wstrb, b.tcm_wstrb, c.tcm_wstrb);
  v.halted     = vote_bit(a.halted, b.halted, c.halted);
  v.save_valid = vote_bit(a.save_valid, b.save_valid, c.save_valid);
  v.save_data  = vote_field(a.save_data, b.save_data, c.save_data);
  v.save_last  = vote_bit(a.save_last, b.save_last, c.save_last);
  v.rest_ready = vote_bit(a.rest_ready, b.rest_ready, c.rest_ready);
  return v;
}

bool same_outputs(const CoreOut &a, const CoreOut &b) {
  return a.aw == b.aw && a.aw_valid == b.aw_valid && a.w == b.w && a.w_valid == b.w_valid &&
         a.b_ready == b.b_ready && a.ar == b.ar && a.ar_valid == b.ar_valid && a.r_ready == b.r_ready &&
         tcm_request(a) == tcm_request(b) && a.halted == b.halted && a.save_valid == b.save_valid &&
         a.save_data == b.save_data && a.save_last == b.save_last && a.rest_ready == b.rest_ready;
}

TcmRequest tcm_request(const CoreOut &out) {
  TcmRequest r;
  r.req   = out.tcm_req;
  r.we    = out.tcm_we;
  r.addr  = out.tcm_addr;
  r.wdata = out.tcm_wdata;
  r.wstrb = out.tcm_wstrb;
  return r;
}

TcmRequest vote(const TcmRequest &a, const TcmRequest &b, const TcmRequest &c) {
  TcmRequest v;
  v.req   = vote_bit(a.req, b.req, c.req);
  v.we    = vote_bit(a.we, b.we, c.we);
  v.addr  = vote_field(a.addr, b.addr, c.addr);
  v.wdata = vote_field(a.wdata, b.wdata, c.wdata);
  v.wstrb = vote_field(a.wstrb, b.wstrb, c.wstrb);
  return v;
}

std::vector<std::unique_ptr<CoreModel>> make_cores(const ProgramConfig &config, int cores) {
  std::vector<std::unique_ptr<CoreModel>> models;
  for (int n = 0; n < cores; ++n) models.emplace_back(new CoreModel(config));
  return models;
}

// ----------------------------------------------------------------------------
// Verdict
// ----------------------------------------------------------------------------
const char *verdict_name(Verdict v) {
  switch (v) {
    case Verdict::PASS: return "pass";
    case Verdict::MINORITY: return "minority";
    default: return "no majority";
  }
}

uint8_t named_cores(const CoreOut &a, const CoreOut &b, const CoreOut &c) {
  CoreOut reference = vote(a, b, c);
  uint8_t named     = 0;
  if (!same_outputs(a, reference)) named |= 1;
  if (!same_outputs(b, reference)) named |= 2;
  if (!same_outputs(c, reference)) named |= 4;
  return named;
}

VerdictResult verdict(uint8_t named0, uint8_t named1, uint8_t excluded) {
  VerdictResult r;
  uint8_t named = named0;
  if (named0 != named1 || (excluded && (named & ~excluded)) || ones(named) >= 2) {
    r.verdict = Verdict::NO_MAJORITY;
    return r;
  }
  if (named && !(named & excluded)) {
    r.verdict = Verdict::MINORITY;
    r.core    = lowest(named);
  }
  return r;
}

// ----------------------------------------------------------------------------
// Sequencer state of three cores
// ----------------------------------------------------------------------------
const char *action_name(TmrAction a) {
  switch (a) {
    case TmrAction::NONE: return "none";
    case TmrAction::FORWARD: return "forward recovery";
    case TmrAction::RETIRE: return "retirement";
    case TmrAction::ROLLBACK: return "rollback";
    default: return "fail-stop";
  }
}

void TmrModel::configure(uint32_t policy) {
  policy_.configure(policy);
  fail_count_   = policy & 0x7;
  clear_epochs_ = policy >> 8 & 0xff;
}

void TmrModel::reset() {
  policy_.reset();
  phase_      = Phase::HOLD;
  exit_after_ = false;
  mask_       = 0;
  retired_    = 0;
  count_.fill(0);
  clean_.fill(0);
  skip_commit_.fill(false);
  resyncs_ = 0;
  status_  = 0;
}

uint32_t TmrModel::core_status() const {
  uint32_t value = uint32_t(mask_) << reg::CORE_STATUS_MASK_SHIFT | uint32_t(retired_) << reg::CORE_STATUS_RETIRED_SHIFT;
  for (int n = 0; n < MAX_CORES; ++n)
    value |= count_[size_t(n)] << (reg::CORE_STATUS_COUNT_SHIFT + reg::CORE_STATUS_COUNT_STRIDE * uint32_t(n));
  return value;
}

void TmrModel::minority(int core, TmrOutcome &o) {
  uint8_t bit = uint8_t(1u << core);
  o.core      = core;
  o.sources |= 1ull << (SRC_MINOR0 + core);
  // The name of the minority sets the mask, and no forward recovery follows
  // to clear it, so the mask stays until the next recovery.
  if (count_[size_t(core)] + 1 >= fail_count_) {
    retired_ |= bit;
    mask_ |= bit;
    count_[size_t(core)] = fail_count_;
    o.action             = TmrAction::RETIRE;
    return;
  }

  count_[size_t(core)]++;
  clean_[size_t(core)]       = 0;
  skip_commit_[size_t(core)] = true;
  mask_ |= bit;
  resyncs_++;
  o.action = TmrAction::FORWARD;
  if (phase_ == Phase::EXIT)
    exit_after_ = true;
  else
    phase_ = Phase::RESYNC;
}

TmrOutcome TmrModel::rollback(TmrOutcome o) {
  if (!policy_.recover(true)) {
    phase_   = Phase::FAILSTOP;
    o.action = TmrAction::FAILSTOP;
    o.fence  = true;
    return o;
  }
  o.to_older  = phase_ == Phase::RESYNC;
  o.action    = TmrAction::ROLLBACK;
  o.fence     = true;
  phase_      = Phase::HOLD;
  exit_after_ = false;
  mask_       = 0;
  skip_commit_.fill(false);
  return o;
}

TmrOutcome TmrModel::step(const VerdictResult &v, bool recover_request, const RegisterModel *regs) {
  TmrOutcome o;
  if (phase_ == Phase::FAILSTOP) return o;
  bool split  = phase_ == Phase::SPLIT;
  bool change = phase_ == Phase::EXIT || phase_ == Phase::MODE_CHANGE || split ||
                (phase_ == Phase::RESYNC_RESTORE && exit_after_);
  bool recover = recover_request;

  // Verdict
  Verdict seen = split ? Verdict::PASS : v.verdict;
  if (seen == Verdict::MINORITY) {
    bool restoring = phase_ == Phase::HOLD || phase_ == Phase::RESTORE || phase_ == Phase::MODE_CHANGE;
    bool ignored   = v.core >= 0 && v.core < cores_ && (excluded() >> v.core & 1);
    if (cores_ != 3 || v.core < 0 || v.core >= cores_ || restoring || (!ignored && excluded()))
      seen = Verdict::NO_MAJORITY;
    else if (!ignored)
      minority(v.core, o);
  }
  // Without a register model the comparator sources keep their default
  // recover reaction
  if (seen == Verdict::NO_MAJORITY) {
    o.sources |= 1ull << SRC_CMP0 | 1ull << SRC_CMP1;
    o.fence = true;
    recover = recover || !regs;
  }
  for (int n = 0; n < MAX_CORES; ++n)
    if (retired_ >> n & 1) o.sources |= 1ull << (SRC_RETIRE0 + n);
  status_ |= o.sources;

  // Reactions of the raised sources
  if (regs) {
    FaultOutcome reaction = expected_outcome(*regs, o.sources);
    if (reaction.failstop) {
      phase_   = Phase::FAILSTOP;
      o.action = TmrAction::FAILSTOP;
      return o;
    }
    recover = recover || reaction.recover;
  }
  if (!recover) return o;

  // A recovery in its reset hold takes the request in
  if (phase_ == Phase::HOLD) return o;
  if (change) {
    phase_   = Phase::FAILSTOP;
    o.action = TmrAction::FAILSTOP;
    o.fence  = true;
    return o;
  }
  int core = o.core;
  o        = rollback(o);
  o.core   = core;
  return o;
}

void TmrModel::close_started() {
  if (phase_ == Phase::RUN) phase_ = Phase::CLOSE;
}

void TmrModel::exit_started() {
  if (phase_ == Phase::RUN) phase_ = Phase::EXIT;
}

void TmrModel::commit() {
  if (phase_ == Phase::FAILSTOP) return;
  policy_.commit();
  for (size_t n = 0; n < size_t(MAX_CORES); ++n) {
    if (retired_ >> n & 1) continue;
    if (skip_commit_[n]) {
      skip_commit_[n] = false;
      continue;
    }
    if (++clean_[n] >= clear_epochs_) count_[n] = 0;
  }
  if (phase_ == Phase::RESYNC)
    phase_ = Phase::RESYNC_RESTORE;
  else if (phase_ == Phase::EXIT)
    phase_ = exit_after_ ? Phase::RESYNC_RESTORE : Phase::MODE_CHANGE;
}

void TmrModel::reset_released() {
  if (phase_ == Phase::HOLD) phase_ = Phase::RESTORE;
}

void TmrModel::resume() {
  switch (phase_) {
    case Phase::RESTORE:
    case Phase::CLOSE: phase_ = Phase::RUN; break;
    case Phase::RESYNC_RESTORE:
      mask_       = 0;
      phase_      = exit_after_ ? Phase::SPLIT : Phase::RUN;
      exit_after_ = false;
      break;
    case Phase::MODE_CHANGE: phase_ = Phase::SPLIT; break;
    default: break;
  }
}

void TmrModel::entry_committed() {
  if (phase_ == Phase::FAILSTOP) return;
  commit();
  phase_ = Phase::HOLD;
}

}  // namespace hwd
