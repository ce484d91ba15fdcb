// ============================================================================
// direct_rig.h  One core model on ideal TCM and system models
// ============================================================================

#pragma once

#include <array>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "axi_models.h"
#include "cop_model.h"
#include "core_model.h"

namespace hwd {

struct IrqPulse {
  uint64_t cycle;
  int      line;
  uint64_t length;
};

struct RigConfig {
  ProgramConfig     program;
  SubordinateConfig system;
  CopConfig         cop;
  double   tcm_ready_chance = 1.0;
  // Halt, save, reset and restore the core every this many cycles, 0 never
  uint64_t halt_period = 0;
  std::vector<IrqPulse> irqs;
  // Debug request spans, the line number unused
  std::vector<IrqPulse> debug;
  uint64_t max_cycles = 2000000;
  // One state flip at a cycle, 0 never
  uint64_t flip_cycle = 0;
  int      flip_word  = 0;
  int      flip_bit   = 5;
};

// Results that the lockstep run is judged against
struct Expected {
  std::map<uint64_t, uint64_t> loads;   // value of every load by program counter
  MemoryImage memory{0};
  MemoryImage device{0};
  std::vector<uint64_t> tcm;
  size_t   ni_accesses = 0;
  uint64_t cycles = 0;
};

class DirectRig {
 public:
  explicit DirectRig(const RigConfig &config);

  // Runs to the end of the program, returns an empty string or the failure.
  std::string run();
  Expected expected() const;
  const CoreModel &core() const { return core_; }
  uint64_t halts() const { return halts_; }

 private:
  RigConfig config_;
  CoreModel core_;
  SystemSpace space_;
  AxiSubordinate system_;
  AxiMonitor monitor_;
  CopModel cop_;
  std::vector<uint64_t> tcm_;
  Random random_;
  uint64_t halts_ = 0;
};

}  // namespace hwd
