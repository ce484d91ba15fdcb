// ============================================================================
// tests_split_failstop.cpp  Split-mode responses to cores held in reset
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------
// System memory only, so that neither core reads a TCM half it never wrote
ProgramConfig system_program(const Options &o) {
  ProgramConfig p;
  p.seed          = o.seed;
  p.ops           = o.cycles ? uint32_t(o.cycles) : 20000;
  p.ready_drop_pm = uint32_t(o.core_backpressure * 1000 + 0.5);
  p.tcm_16ths     = 0;
  p.device_pm     = 0;
  p.init_tcm      = false;
  p.readback      = false;
  return p;
}

void adopt(Harness &h, Failures &failures) {
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Response waiting at fail-stop
// ----------------------------------------------------------------------------
// Both cores hold BREADY and RREADY low until a response waits at core 0,
// and fail-stop is then injected. From the cycle in which the cores are held
// in reset, neither may be shown a B or R valid.
void test_split_failstop_responses(const Options &o, int argc, char **argv, Failures &failures) {
  Harness h(o, system_program(o), default_system(o), argc, argv);
  power_up(h);
  bool ready = h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0; }, 4000, "start-up");
  if (ready) {
    h.run(1000);
    h.expect_split_entry();
    h.apb_write(reg::CTRL, h.regs().value(reg::CTRL) | reg::CTRL_SPLIT_REQ);
    ready = h.run_until([&] { return h.apb_read(reg::STATUS, false).data & reg::STATUS_MODE; }, 20000,
                        "split mode");
  }
  if (ready) {
    h.set_split(true);
    h.run(1500);

    bool held = true;
    h.set_output_hook([&](int, CoreOut &out) {
      if (held) {
        out.b_ready = false;
        out.r_ready = false;
      }
    });
    ready = h.run_until([&] { return h.core_in(0).b_valid || h.core_in(0).r_valid; }, 5000,
                        "a response waiting at core 0");
  }
  if (ready) {
    uint64_t shown = 0, first = 0;
    std::string what;
    h.set_observer([&] {
      for (int c = 0; c < 2; ++c) {
        const CoreIn &in = h.core_in(c);
        if (in.rst_n || !(in.b_valid || in.r_valid)) continue;
        if (!shown) {
          first = h.now();
          what  = "core " + std::to_string(c) + (in.b_valid ? " BVALID" : " RVALID");
        }
        shown++;
      }
    });

    h.apb_write(reg::FCU_INJECT_LO, 1u << SRC_CBUF_UE);
    h.run(200);
    std::printf("fail-stop %d, %llu core-cycles with a B or R valid in reset, first at %llu (%s)\n", h.failstop(),
                (unsigned long long)shown, (unsigned long long)first, what.c_str());
    if (!h.failstop()) h.fail("injected CBUF_UE did not fail-stop");
    if (shown) h.fail(what + " given to a core held in reset after fail-stop");
  }
  adopt(h, failures);
}

struct Registrar {
  Registrar() { test_registry()["split_failstop_responses"] = test_split_failstop_responses; }
} registrar;

}  // namespace
