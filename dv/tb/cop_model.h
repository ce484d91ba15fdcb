// ============================================================================
// cop_model.h  Coprocessor of one core
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "hwd_types.h"

namespace hwd {

// ----------------------------------------------------------------------------
// Signals of one coprocessor port
// ----------------------------------------------------------------------------
struct CopPortReq {
  bool       valid  = false;
  CopRequest req;
  bool       rready = false;
};

struct CopPortRsp {
  bool      ready  = false;
  bool      rvalid = false;
  CopResult result;
};

struct CopConfig {
  uint64_t seed         = 1;
  // Latency of a result, 1 to this many cycles after its request
  int      max_latency  = 8;
  bool     out_of_order = false;
  double   ready_chance = 1.0;
  // Chance that a due result is presented in a given cycle
  double   valid_chance = 1.0;
};

struct CopRecord {
  CopRequest request;
  uint64_t   cycle;
};

// ----------------------------------------------------------------------------
// Coprocessor: seeded request backpressure, latency and result order
// ----------------------------------------------------------------------------
class CopModel {
 public:
  CopModel(const std::string &name, const CopConfig &config);

  const CopPortRsp &out() const { return out_; }
  void step(const CopPortReq &req);
  // Reset with its core: every owed result is forgotten, and the seeded
  // choices start again, so two coprocessors reset S cycles apart behave
  // S cycles apart
  void reset();
  bool idle() const { return pending_.empty() && !out_.rvalid; }
  // A silent coprocessor takes requests and answers none until its next
  // reset
  void set_silent(bool silent) { silent_ = silent; }
  // Results presented beyond those owed, from the next cycle on
  void inject_result(const CopResult &result) { stray_.push_back(result); }
  // The next result presented has this bit of its data inverted, 64 for
  // the error flag
  void corrupt_next_result(int bit) { corrupt_ = bit; }
  bool corrupt_pending() const { return corrupt_ >= 0; }

  const std::vector<CopRecord> &record() const { return record_; }
  const std::vector<CopResult> &returned() const { return returned_; }
  size_t owed() const { return pending_.size() + (out_.rvalid ? 1 : 0); }
  const std::vector<std::string> &errors() const { return errors_; }

 private:
  struct Pending {
    CopResult result;
    uint64_t  due;
  };
  void error(const std::string &text);

  std::string name_;
  CopConfig   config_;
  Random      random_;
  CopPortRsp  out_;
  uint64_t    cycle_ = 0;
  bool        silent_ = false;
  int         corrupt_ = -1;
  bool        held_ = false;
  CopPortReq  last_;
  std::deque<Pending>   pending_;
  std::deque<CopResult> stray_;
  std::vector<CopRecord> record_;
  std::vector<CopResult> returned_;
  std::vector<std::string> errors_;
};

}  // namespace hwd
