// ============================================================================
// tests_regs2.cpp  Upsets of the register copies and their repair
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "Vhwd_tb_top__Dpi.h"
#include "harness.h"
#include "svdpi.h"
#include "test_common.h"

using namespace hwd;

namespace {

using Failures = std::vector<std::string>;

constexpr int      SPARE_SOURCE_FIRST = 24;
constexpr int      SPARE_SOURCES      = 8;
// Region 7 stays disabled, so its limit changes no access
constexpr int      SPARE_REGION       = 7;
constexpr int      REGION_BITS        = 28;
constexpr uint64_t SETTLE_CYCLES      = 12;
constexpr uint64_t QUIET_CYCLES       = 200;

struct FieldCase {
  const char *name;
  int         field;
  uint32_t    addr;
  uint32_t    value;  // written before the upsets, 0 to keep the current one
};

// The skew keeps the value of the run. Every other field gets a value of its
// own that changes nothing the program sees.
const std::vector<FieldCase> &field_cases() {
  static const std::vector<FieldCase> cases = {
      {"skew", 1, reg::SKEW, 0},
      {"epoch_timer", 2, reg::EPOCH_TIMER, 30011},
      {"region_limit", 10, reg::REGION_LIMIT + 4 * SPARE_REGION, 0x0a5c3e1},
      {"react", 12, reg::FCU_REACT + 4 * (SPARE_SOURCE_FIRST / 8), 0x01230123},
      {"inject", 13, reg::FCU_INJECT_LO, 0},
      {"wdt_max", 16, reg::WDT_WINDOW_MAX, 0x00c0ffee & 0xffffff},
      {"select", RegisterCopies::FIELD_SELECT, reg::FCU_REACT + 4 * (SPARE_SOURCE_FIRST / 8), 0x01230123},
      {"gate", RegisterCopies::FIELD_GATE, reg::FCU_INJECT_LO, 0},
  };
  return cases;
}

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  return x ^ (x >> 33);
}

int pick(const Options &o, int salt, int span) { return int(mix(o.seed * 613 + uint64_t(salt)) % uint64_t(span)); }

// Seeded bit of the part of a field that the case owns
int case_bit(const Options &o, const FieldCase &c, int salt) {
  switch (c.field) {
    case 10: return SPARE_REGION * REGION_BITS + pick(o, salt, REGION_BITS);
    case 12:
    case RegisterCopies::FIELD_SELECT: return (SPARE_SOURCE_FIRST + pick(o, salt, SPARE_SOURCES)) * 3 + pick(o, salt + 1, 3);
    case 13:
    case RegisterCopies::FIELD_GATE: return SPARE_SOURCE_FIRST + pick(o, salt, SPARE_SOURCES);
    default: return pick(o, salt, RegisterCopies::width(c.field));
  }
}

std::vector<std::string> split(const std::string &text) {
  std::vector<std::string> words;
  size_t start = 0;
  while (start <= text.size()) {
    size_t colon = text.find(':', start);
    if (colon == std::string::npos) colon = text.size();
    words.push_back(text.substr(start, colon - start));
    start = colon + 1;
  }
  return words;
}

const FieldCase *find_case(Harness &h, const std::string &name) {
  for (const auto &c : field_cases())
    if (name == c.name) return &c;
  h.fail("no field case " + name);
  return nullptr;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// ----------------------------------------------------------------------------
// Set-up and checks
// ----------------------------------------------------------------------------
ProgramConfig workload(const Options &o) {
  ProgramConfig p;
  p.seed = o.seed;
  p.ops  = o.cycles ? uint32_t(o.cycles) : 20000;
  return p;
}

SubordinateConfig system_config(const Options &o) {
  SubordinateConfig s;
  s.seed = o.seed;
  return s;
}

bool upset(Harness &h, int copy, int field, int index) {
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) {
    h.fail("no DPI scope TOP.hwd_tb_top, the register copies cannot be reached");
    return false;
  }
  svSetScope(scope);
  if (!tb_reg_flip(copy, field, index) || !h.regs().copies.upset(copy, field, index)) {
    h.fail("upset refused for copy " + std::to_string(copy) + " of field " + std::to_string(field) + " bit " +
           std::to_string(index));
    return false;
  }
  return true;
}

void clear_status(Harness &h) {
  uint64_t status = h.fault_status();
  if (status & 0xffffffffull) h.apb_write(reg::FCU_STATUS_LO, uint32_t(status));
  if (status >> 32) h.apb_write(reg::FCU_STATUS_HI, uint32_t(status >> 32));
}

void expect_status(Harness &h, uint64_t want, const std::string &when) {
  uint64_t status = h.fault_status();
  if (status != want) h.fail("fault status " + hex(status) + " " + when + ", expected " + hex(want));
}

// The register that shows the case must read the model's value with copy 0's
// inverted bits applied
void expect_read(Harness &h, const FieldCase &c, const std::string &when) {
  uint32_t want = h.regs().value(c.addr);
  for (int index : h.regs().copies.flips(0, c.field)) {
    uint32_t addr;
    int      bit;
    if (RegisterCopies::locate(c.field, index, addr, bit) && addr == c.addr) want ^= 1u << bit;
  }
  uint32_t seen = h.apb_read(c.addr, false).data;
  if (seen != want) h.fail(std::string(c.name) + " reads " + hex(seen) + " " + when + ", expected " + hex(want));
}

// Block running with the case's value written, REG set to the given
// reaction, and the locks set when asked
bool start(Harness &h, const FieldCase &c, bool locked, Reaction reg_reaction) {
  power_up(h);
  if (!h.run_until([&] { return h.fence_open() && h.core(0).pc() > 0 && h.core(1).pc() > 0; }, 4000,
                   "start-up with the fence open"))
    return false;
  if (c.value) h.apb_write(c.addr, c.value);
  uint32_t react_reg = reg::FCU_REACT + 4 * (SRC_REG / 8);
  uint32_t shift     = 4 * (SRC_REG % 8);
  h.apb_write(react_reg, (h.regs().value(react_reg) & ~(7u << shift)) | uint32_t(reg_reaction) << shift);
  if (locked) h.apb_write(reg::LOCK, 3);
  h.run(20);
  clear_status(h);
  h.run(20);
  expect_status(h, 0, "before the upsets");
  return !h.failed();
}

// ----------------------------------------------------------------------------
// One copy upset
// ----------------------------------------------------------------------------
// A bit of one copy is inverted. The copy is reloaded from the other, REG_CE
// is reported once and REG never, and the register reads its written value.
// An injection bit inverted in copy 0 is in use for the cycle before the
// repair, so its spare source may be flagged as well. The filter is
// field:copy:locked or field:copy:open.
void test_reg_repair(const Options &o, int argc, char **argv, Failures &failures) {
  Harness h(o, workload(o), system_config(o), argc, argv);
  auto words = split(o.filter);
  const FieldCase *c = words.size() == 3 ? find_case(h, words[0]) : nullptr;
  if (!c) h.fail("filter " + o.filter + " is not field:copy:locked or field:copy:open");
  if (c && start(h, *c, words[2] == "locked", REACT_IRQ)) {
    int copy  = std::stoi(words[1]);
    int index = case_bit(o, *c, 7);
    bool rising = false;
    if (c->field == 13) rising = copy == 0 && !(h.regs().value(c->addr) >> index & 1);
    if (upset(h, copy, c->field, index)) {
      h.run(SETTLE_CYCLES);
      int repaired = h.regs().copies.settle();
      if (repaired != 1) h.fail("the model repairs " + std::to_string(repaired) + " fields, expected 1");
      uint64_t want = h.regs().copies.error() ? 1ull << SRC_REG : 0;
      if (repaired) want |= 1ull << SRC_REG_CE;
      uint64_t spare = rising ? 1ull << index : 0;
      uint64_t status = h.fault_status();
      if ((status & ~spare) != want)
        h.fail("fault status " + hex(status) + " after bit " + std::to_string(index) + " of copy " +
               std::to_string(copy) + ", expected " + hex(want));
      h.note(std::string(c->name) + " bit " + std::to_string(index) + " of copy " + std::to_string(copy) +
             " repaired, status " + hex(status));
      expect_read(h, *c, "after the repair");
      clear_status(h);
      h.run(QUIET_CYCLES);
      expect_status(h, 0, "after the repair was reported");
      if (h.failstop() || !h.fence_open()) h.fail("fence closed after a repaired upset");
      if (h.irq()) h.fail("interrupt high after a repaired upset");
    }
  }
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// Differences that parity cannot resolve
// ----------------------------------------------------------------------------
// A bit of each copy (both parities fail), the same bit of both copies (both
// fail, the copies agree) or a bit of one copy with its parity (both pass).
// REG, set to the interrupt, stays raised and nothing is repaired. An open
// field is then written and REG ends. A locked field refuses the write, so
// REG lasts until the block reset. Where the fault unit's select or
// injection lines are left apart from their checks, its line checks give
// fail-stop as well, and the case ends with the block reset. The filter is
// field:both, field:same or field:parity, then :locked or :open.
bool lines_apart(Harness &h, int field) {
  if (field != RegisterCopies::FIELD_SELECT && field != RegisterCopies::FIELD_GATE) return false;
  return h.regs().copies.flips(0, field) != h.regs().copies.flips(1, field);
}

void test_reg_unresolved(const Options &o, int argc, char **argv, Failures &failures) {
  Harness h(o, workload(o), system_config(o), argc, argv);
  auto words = split(o.filter);
  const FieldCase *c = words.size() == 3 ? find_case(h, words[0]) : nullptr;
  if (!c) h.fail("filter " + o.filter + " is not field:both, field:same or field:parity with :locked or :open");
  bool locked = c && words[2] == "locked";
  if (c && start(h, *c, locked, REACT_IRQ)) {
    int  first  = case_bit(o, *c, 11);
    bool done   = false;
    // The fault unit's assertions take its select and injection lines to
    // agree with the configuration, which a held difference breaks.
    h.assertions(false);
    if (words[1] == "both") {
      int second = case_bit(o, *c, 13);
      done = upset(h, 0, c->field, first) && upset(h, 1, c->field, second);
    } else if (words[1] == "same") {
      done = upset(h, 0, c->field, first) && upset(h, 1, c->field, first);
    } else {
      int copy = pick(o, 17, 2);
      done = upset(h, copy, c->field, first) && upset(h, copy, c->field, -1);
    }
    bool apart = done && lines_apart(h, c->field);
    if (done) {
      h.run(SETTLE_CYCLES);
      int repaired = h.regs().copies.settle();
      if (repaired != 0) h.fail("the model repairs " + std::to_string(repaired) + " fields, expected none");
      if (!h.regs().copies.error()) h.fail("the model sees no difference");
      uint64_t reg_bit = 1ull << SRC_REG;
      uint64_t status  = h.fault_status();
      if ((status & (reg_bit | 1ull << SRC_REG_CE)) != reg_bit)
        h.fail("fault status " + hex(status) + " after the upsets, expected REG alone");
      expect_read(h, *c, "with the copies apart");
      clear_status(h);
      h.run(QUIET_CYCLES);
      if ((h.fault_status() & (reg_bit | 1ull << SRC_REG_CE)) != reg_bit)
        h.fail("REG not raised again " + std::to_string(QUIET_CYCLES) + " cycles after it was cleared");
      if (!h.irq()) h.fail("interrupt low while REG is raised");
      if (apart && !h.failstop()) h.fail("no fail-stop with the fault unit's lines apart from their checks");
    }
    if (done && apart) {
      power_up(h);
      h.run(400);
      if (h.fault_status() != 0) h.fail("fault status " + hex(h.fault_status()) + " after the block reset");
      if (h.failstop()) h.fail("fail-stop after the block reset");
    } else if (done) {
      // Write of the field, refused under the lock
      uint32_t value = h.regs().value(c->addr);
      h.apb_write(c->addr, value);
      h.run(SETTLE_CYCLES);
      clear_status(h);
      h.run(QUIET_CYCLES);
      uint64_t want = h.regs().copies.error() ? 1ull << SRC_REG : 0;
      if (h.fault_status() != want)
        h.fail("fault status " + hex(h.fault_status()) + " after the write, expected " + hex(want));
      if (locked && !want) h.fail("the model ended the difference through a locked field");
      if (locked) {
        power_up(h);
        h.run(400);
        if (h.fault_status() != 0) h.fail("fault status " + hex(h.fault_status()) + " after the block reset");
      }
      if (h.failstop()) h.fail("fail-stop with REG set to the interrupt");
    }
  }
  for (const auto &f : h.failures()) failures.push_back(f);
}

// ----------------------------------------------------------------------------
// First copy held inverted
// ----------------------------------------------------------------------------
// A bit of copy 0 is held inverted for HOLD_CYCLES cycles, as a stuck flop
// would hold it. Copy 1 never loads from copy 0, so it keeps the written
// value throughout: the register reads that value while the bit is held and
// after the release, REG is raised while the bit is held, and REG ends once
// copy 0 is reloaded after the release. The filter is the field name.
constexpr uint64_t HOLD_CYCLES = 40;

bool hold_first(Harness &h, int field, int index, bool enable) {
  svScope scope = svGetScopeFromName("TOP.hwd_tb_top");
  if (!scope) {
    h.fail("no DPI scope TOP.hwd_tb_top, the register copies cannot be reached");
    return false;
  }
  svSetScope(scope);
  if (!tb_reg_force(0, field, index, enable ? 1 : 0)) {
    h.fail("force refused for copy 0 of field " + std::to_string(field) + " bit " + std::to_string(index));
    return false;
  }
  return true;
}

void expect_written(Harness &h, const FieldCase &c, const std::string &when) {
  uint32_t want = h.regs().value(c.addr);
  uint32_t seen = h.apb_read(c.addr, false).data;
  if (seen != want) h.fail(std::string(c.name) + " reads " + hex(seen) + " " + when + ", expected " + hex(want));
}

void test_reg_hold_first(const Options &o, int argc, char **argv, Failures &failures) {
  Harness h(o, workload(o), system_config(o), argc, argv);
  const FieldCase *c = find_case(h, o.filter);
  if (c && (c->field == RegisterCopies::FIELD_SELECT || c->field == RegisterCopies::FIELD_GATE))
    h.fail("the fault unit's lines give fail-stop when held, filter " + o.filter + " is not a stored field");
  if (c && !h.failed() && start(h, *c, false, REACT_IRQ)) {
    int index = case_bit(o, *c, 19);
    if (hold_first(h, c->field, index, true)) {
      h.run(HOLD_CYCLES);
      if (!(h.fault_status() >> SRC_REG & 1)) h.fail("REG not raised with copy 0 held inverted");
      expect_written(h, *c, "with copy 0 held inverted");
      h.run(HOLD_CYCLES);
      expect_written(h, *c, "at the end of the hold");
      hold_first(h, c->field, index, false);
      h.run(SETTLE_CYCLES);
      clear_status(h);
      h.run(QUIET_CYCLES);
      expect_status(h, 0, "after the release");
      expect_written(h, *c, "after the release");
      h.note(std::string(c->name) + " bit " + std::to_string(index) + " of copy 0 held for " +
             std::to_string(2 * HOLD_CYCLES) + " cycles");
      if (h.failstop() || !h.fence_open()) h.fail("fence closed after copy 0 was held");
      if (h.irq()) h.fail("interrupt high after the release and the status clear");
    }
  }
  h.check_no_corruption();
  for (const auto &f : h.failures()) failures.push_back(f);
}

struct Regs2Registrar {
  Regs2Registrar() {
    auto &r             = test_registry();
    r["reg_repair"]     = test_reg_repair;
    r["reg_unresolved"] = test_reg_unresolved;
    r["reg_hold_first"] = test_reg_hold_first;
  }
} regs2_registrar;

}  // namespace
