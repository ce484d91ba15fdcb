// ============================================================================
// test_common.h  Set-up shared by the top-level tests
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "direct_rig.h"
#include "harness.h"

namespace hwd {

// Block reset of both domains, the reference domain released first
inline void power_up(Harness &h, const std::function<void()> &configure = {}) {
  h.set_core_reset(true);
  h.set_ref_reset(true);
  h.run(140);
  h.set_ref_reset(false);
  h.run(10);
  h.set_core_reset(false);
  h.regs().reset();
  h.release().reset();
  h.clear_checkpoint();
  if (h.options.skew) h.apb_write(reg::SKEW, uint32_t(h.options.skew));
  if (configure) configure();
}

// Program that runs the given bus script alone
inline ProgramConfig script_program(const Options &o, std::shared_ptr<const BusScript> script) {
  ProgramConfig p;
  p.seed      = o.seed;
  p.ops       = 1u << 30;
  p.load_pm   = 0;
  p.store_pm  = 0;
  p.device_pm = 0;
  p.init_tcm  = false;
  p.readback  = false;
  p.script    = std::move(script);
  return p;
}

// System ports that stall with the test's backpressure
inline SubordinateConfig default_system(const Options &o) {
  SubordinateConfig s;
  s.seed         = o.seed;
  s.ready_chance = 1.0 - o.backpressure;
  s.valid_chance = 1.0 - o.backpressure / 2;
  return s;
}

// Run of the program on the direct rig, with no block between
inline Expected reference_run(const ProgramConfig &program, std::vector<std::string> &failures) {
  RigConfig r;
  r.program               = program;
  r.system.memory_latency = 1;
  r.system.device_latency = 1;
  r.system.write_latency  = 1;
  DirectRig rig(r);
  std::string error = rig.run();
  if (!error.empty()) failures.push_back("reference run: " + error);
  return rig.expected();
}

}  // namespace hwd
