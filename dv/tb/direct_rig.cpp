// ============================================================================
// direct_rig.cpp  One core model on ideal TCM and system models
// ============================================================================

#include "direct_rig.h"

namespace hwd {

DirectRig::DirectRig(const RigConfig &config)
    : config_(config),
      core_(config.program),
      space_(config.program.seed),
      system_("direct", space_, config.system),
      monitor_("direct"),
      cop_("direct coprocessor", config.cop),
      tcm_(TCM_WORDS, 0),
      random_(config.program.seed ^ 0x7e57) {}

std::string DirectRig::run() {
  enum class Phase { RUN, HALT, SAVE, RESET, RESTORE, RESUME } phase = Phase::RUN;
  std::vector<uint64_t> saved;
  size_t   restore_index = 0;
  uint64_t phase_cycle   = 0;
  bool     tcm_read      = false;
  uint16_t tcm_read_addr = 0;
  uint64_t next_halt     = config_.halt_period;

  for (uint64_t cycle = 0; cycle < config_.max_cycles; ++cycle) {
    CoreIn in;
    in.rst_n = cycle >= 4;
    apply_rsp(in, system_.out());
    in.cop_ready  = cop_.out().ready;
    in.cop_rvalid = cop_.out().rvalid;
    in.cop_result = cop_.out().result;
    in.tcm_ready = random_.chance(config_.tcm_ready_chance);
    if (tcm_read) in.tcm_rdata = tcm_[tcm_read_addr];
    for (const auto &p : config_.irqs)
      if (cycle >= p.cycle && cycle < p.cycle + p.length) in.irq |= 1ull << p.line;
    for (const auto &p : config_.debug)
      if (cycle >= p.cycle && cycle < p.cycle + p.length) in.dbg_req = true;

    // Halt, save, reset and restore sequence
    switch (phase) {
      case Phase::RUN:
        if (next_halt && cycle >= next_halt && in.rst_n) {
          phase       = Phase::HALT;
          phase_cycle = cycle;
        }
        break;
      case Phase::HALT:
        in.halt_req = true;
        if (core_.out().halted) {
          phase = Phase::SAVE;
          saved.clear();
        }
        if (cycle - phase_cycle > 5000) return "core did not halt within 5000 cycles";
        break;
      case Phase::SAVE:
        in.halt_req   = true;
        in.save_req   = saved.empty();
        in.save_ready = random_.chance(0.7);
        if (core_.out().save_valid && in.save_ready) {
          saved.push_back(core_.out().save_data);
          if (core_.out().save_last) {
            if (saved.size() != STATE_WORDS) return "save stream of " + std::to_string(saved.size()) + " words";
            phase       = (halts_ & 1) ? Phase::RESUME : Phase::RESET;
            phase_cycle = cycle;
          }
        }
        break;
      case Phase::RESET:
        in.halt_req = true;
        in.rst_n    = cycle - phase_cycle > 3;
        if (in.rst_n) {
          phase         = Phase::RESTORE;
          restore_index = 0;
          tcm_read      = false;
          system_.reset();
        }
        break;
      case Phase::RESTORE:
        in.halt_req = true;
        if (restore_index < saved.size() && random_.chance(0.8)) {
          in.rest_valid = true;
          in.rest_data  = saved[restore_index];
          in.rest_last  = restore_index + 1 == saved.size();
        }
        if (in.rest_valid && core_.out().rest_ready && ++restore_index == saved.size())
          phase = Phase::RESUME;
        break;
      case Phase::RESUME:
        in.resume = true;
        phase     = Phase::RUN;
        halts_++;
        next_halt = cycle + config_.halt_period + random_.below(uint32_t(config_.halt_period / 2 + 1));
        break;
    }
    if (config_.flip_cycle && cycle == config_.flip_cycle) core_.flip_state(config_.flip_word, config_.flip_bit);
    if (!in.rst_n) {
      system_.reset();
      monitor_.reset();
      cop_.reset();
    }

    // TCM port
    const CoreOut &out = core_.out();
    tcm_read           = false;
    if (out.tcm_req && in.tcm_ready) {
      if (out.tcm_we) {
        uint64_t m = strobe_mask(out.tcm_wstrb);
        tcm_[out.tcm_addr] = (tcm_[out.tcm_addr] & ~m) | (out.tcm_wdata & m);
      } else {
        tcm_read      = true;
        tcm_read_addr = out.tcm_addr;
      }
    }

    AxiReq req = axi_req(out);
    monitor_.observe(req, system_.out(), cycle);
    system_.step(req);
    CopPortReq cop_req;
    cop_req.valid  = out.cop_valid && in.rst_n;
    cop_req.req    = out.cop;
    cop_req.rready = out.cop_rready && in.rst_n;
    cop_.step(cop_req);
    core_.step(in);

    if (!core_.errors().empty()) return core_.errors().front();
    if (!system_.errors().empty()) return system_.errors().front();
    if (!monitor_.errors().empty()) return monitor_.errors().front();
    if (!cop_.errors().empty()) return cop_.errors().front();
    if (phase == Phase::RUN && core_.finished() && system_.idle() && cop_.idle()) return "";
  }
  return "program did not finish within " + std::to_string(config_.max_cycles) + " cycles";
}

Expected DirectRig::expected() const {
  Expected e;
  for (const auto &l : core_.loads()) e.loads[l.pc] = l.value;
  e.memory      = space_.memory;
  e.device      = space_.device;
  e.tcm         = tcm_;
  e.ni_accesses = space_.ni_log.size();
  e.cycles      = core_.cycles();
  return e;
}

}  // namespace hwd
