// ============================================================================
// ref_model.cpp  Transaction-level reference model of the subsystem
// ============================================================================

#include "ref_model.h"

#include <cstdio>

namespace hwd {

// ----------------------------------------------------------------------------
// Fault sources
// ----------------------------------------------------------------------------
const char *source_name(int source, int cores) {
  static const char *voting[6] = {"MINOR0", "MINOR1", "MINOR2", "RETIRE0", "RETIRE1", "RETIRE2"};
  if (cores == 3 && source >= SRC_MINOR0 && source <= SRC_RETIRE2) return voting[source - SRC_MINOR0];
  static const char *names[24] = {"CMP0",    "CMP1",    "SELFTEST", "FENCE",    "RSQ",     "TCM_CE",
                                  "TCM_UE",  "UNDO_UE", "CKPT_CE",  "CKPT_UE",  "CBUF_CE", "CBUF_UE",
                                  "PORT_CHK", "DRAIN",  "REPLAY",   "SYS_WERR", "REG",     "WDT",
                                  "CLKMON",  "REF_RST", "REF_STOP", "TCM_RD",   "REG_CE",  "TCM_REQ"};
  if (source < 24) return names[source];
  return source < SRC_EXT0 ? "UNUSED" : "EXT";
}

Reaction default_reaction(int source, int cores) {
  if (cores == 3 && source >= SRC_RETIRE0 && source <= SRC_RETIRE2) return REACT_IRQ;
  static const Reaction table[24] = {
      REACT_RECOVER,  REACT_RECOVER,  REACT_FAILSTOP, REACT_FAILSTOP, REACT_FAILSTOP, REACT_LOG,
      REACT_RECOVER,  REACT_FAILSTOP, REACT_LOG,      REACT_FAILSTOP, REACT_LOG,      REACT_FAILSTOP,
      REACT_FAILSTOP, REACT_FAILSTOP, REACT_FAILSTOP, REACT_IRQ,      REACT_FAILSTOP, REACT_NMI,
      REACT_FAILSTOP, REACT_IRQ,      REACT_FAILSTOP, REACT_RECOVER,  REACT_LOG,      REACT_RECOVER};
  if (source < 24) return table[source];
  return source < SRC_EXT0 ? REACT_LOG : REACT_IRQ;
}

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
void RegisterModel::reset() {
  copies.reset();
  fields_.clear();
  values_.clear();
  lock_ = 0;
  auto add = [&](uint32_t addr, uint32_t mask, uint32_t reset, char lock, bool ref = false) {
    fields_[addr] = {mask, reset, lock, ref};
    values_[addr] = reset;
  };
  using namespace reg;
  add(ID, 0, 0x48574443, 0);
  add(VERSION, 0, 0x00010000, 0);
  add(CTRL, CTRL_SCRUB_EN | CTRL_SPLIT_REQ | CTRL_LOCK_SRC, CTRL_SCRUB_EN, 0);
  add(STATUS, 0, 0, 0);
  add(SKEW, 0x3, 0, 'L');
  add(EPOCH_TIMER, 0xffffffff, 20000, 'L');
  add(FAULT_POLICY, 0xff07, 0x6404, 'L');
  add(CBUF_HW, 0x03ff007f, (384u << 16) | 56, 'L');
  add(UNDO_HW, 0x3ff, 480, 'L');
  add(SELFTEST_PERIOD, 0xffff, 4096, 'L');
  add(LOCK, 0x3, 0, 0);
  for (uint32_t n = 0; n < 8; ++n) {
    add(REGION_BASE + 4 * n, 0x0fffffff, 0, 'L');
    add(REGION_LIMIT + 4 * n, 0x0fffffff, 0, 'L');
    uint32_t react = 0;
    for (uint32_t k = 0; k < 8; ++k) react |= uint32_t(default_reaction(int(8 * n + k), cores_)) << (4 * k);
    add(FCU_REACT + 4 * n, 0x77777777, react, 'F');
  }
  add(REGION_EN, 0xff, 0, 'L');
  add(FCU_INJECT_LO, 0xffffffff, 0, 'F');
  add(FCU_INJECT_HI, 0xffffffff, 0, 'F');
  add(FCU_STATUS_LO, 0, 0, 0);
  add(FCU_STATUS_HI, 0, 0, 0);
  add(FCU_FIRST, 0, 0, 0);
  add(EPOCH_COUNT, 0, 0, 0);
  add(STALL_CYCLES, 0, 0, 0);
  for (uint32_t c = 0; c < 5; ++c) add(CLOSE_COUNT + 4 * c, 0, 0, 0);
  add(SELFTEST_COUNT, 0, 0, 0);
  add(RECOVERY_COUNT, 0, 0, 0);
  add(CONFIG, 0, uint32_t(cores_), 0);
  add(CORE_STATUS, 0, 0, 0);
  add(RESYNC_COUNT, 0, 0, 0);
  add(WDT_CTRL, 0x1, 0, 'L', true);
  add(WDT_WINDOW_MIN, 0xffffff, 0, 'L', true);
  add(WDT_WINDOW_MAX, 0xffffff, 0xffffff, 'L', true);
  add(WDT_KICK, 0, 0, 0, true);
  add(CLKMON_CTRL, 0x1, 0, 'L', true);
  add(CLKMON_WINDOW, 0xffff, 500, 'L', true);
  add(CLKMON_LOW, 0xffffff, 4000, 'L', true);
  add(CLKMON_HIGH, 0xffffff, 4500, 'L', true);
  add(CLKMON_COUNT, 0, 0, 0, true);
}

const RegisterModel::Field *RegisterModel::find(uint32_t addr) const {
  auto it = fields_.find(addr);
  return it == fields_.end() ? nullptr : &it->second;
}

uint32_t RegisterModel::value(uint32_t addr) const {
  auto it = values_.find(addr);
  return it == values_.end() ? 0 : it->second;
}

static bool predicted_read(uint32_t addr) {
  using namespace reg;
  if (addr == ID || addr == VERSION || addr == CTRL || addr == LOCK || addr == CONFIG) return true;
  if (addr >= SKEW && addr <= SELFTEST_PERIOD) return true;
  if (addr >= REGION_BASE && addr <= REGION_EN) return true;
  if (addr >= FCU_REACT && addr <= FCU_INJECT_HI) return true;
  if (addr >= WDT_CTRL && addr <= WDT_WINDOW_MAX) return true;
  if (addr >= CLKMON_CTRL && addr <= CLKMON_HIGH) return true;
  return false;
}

ApbResult RegisterModel::read(uint32_t addr) const {
  ApbResult r;
  const Field *f = find(addr);
  if (!f || (f->ref_domain && ref_in_reset)) {
    r.slverr = true;
    r.mask   = 0;
    return r;
  }
  if (!predicted_read(addr)) {
    r.mask = 0;
    return r;
  }
  r.data = value(addr);
  if (addr == reg::ID || addr == reg::VERSION) r.data = f->reset;
  return r;
}

ApbResult RegisterModel::write(uint32_t addr, uint32_t data, uint8_t strb) {
  ApbResult r;
  r.mask       = 0;
  const Field *f = find(addr);
  if (strb != 0xf || !f) {
    r.slverr = true;
    return r;
  }
  if (f->ref_domain && ref_in_reset) {
    r.slverr = true;
    return r;
  }
  using namespace reg;
  bool cfg_locked = lock_ & 1, fcu_locked = lock_ & 2;
  if (addr == LOCK) {
    lock_ |= data & 3;
    values_[addr] = lock_;
    return r;
  }
  if (addr == CTRL) {
    uint32_t next = data & f->mask;
    if (cfg_locked && ((next ^ values_[addr]) & CTRL_SCRUB_EN)) {
      r.slverr = true;
      return r;
    }
    values_[addr] = next;
    copies.written(addr);
    return r;
  }
  if (addr == WDT_KICK || addr == FCU_STATUS_LO || addr == FCU_STATUS_HI) return r;
  if (f->mask == 0 || (f->lock == 'L' && cfg_locked) || (f->lock == 'F' && fcu_locked)) {
    r.slverr = true;
    return r;
  }
  // Three cores run at skew 0, so the field keeps 0 and the write ends cleanly
  if (addr == SKEW && cores_ == 3) return r;
  values_[addr] = data & f->mask;
  copies.written(addr);
  return r;
}

// ----------------------------------------------------------------------------
// Register double storage
// ----------------------------------------------------------------------------
namespace {

// Register, first bit and width of a field's bits in its first register, and
// the field bits per register of the array fields
struct FieldPlace {
  uint32_t addr;
  int      shift;
  int      width;
  int      per_register;
};

const FieldPlace &place(int field) {
  using namespace reg;
  static const FieldPlace places[RegisterCopies::FIELDS] = {
      {CTRL, 1, 1, 0},
      {SKEW, 0, 2, 0},
      {EPOCH_TIMER, 0, 32, 0},
      {FAULT_POLICY, 0, 3, 0},
      {FAULT_POLICY, 8, 8, 0},
      {CBUF_HW, 0, 7, 0},
      {CBUF_HW, 16, 10, 0},
      {UNDO_HW, 0, 10, 0},
      {SELFTEST_PERIOD, 0, 16, 0},
      {REGION_BASE, 0, 8 * 28, 28},
      {REGION_LIMIT, 0, 8 * 28, 28},
      {REGION_EN, 0, 8, 0},
      {FCU_REACT, 0, 64 * 3, 24},
      {FCU_INJECT_LO, 0, 64, 32},
      {WDT_CTRL, 0, 1, 0},
      {WDT_WINDOW_MIN, 0, 24, 0},
      {WDT_WINDOW_MAX, 0, 24, 0},
      {CLKMON_CTRL, 0, 1, 0},
      {CLKMON_WINDOW, 0, 16, 0},
      {CLKMON_LOW, 0, 24, 0},
      {CLKMON_HIGH, 0, 24, 0},
      {FCU_REACT, 0, 64 * 3, 24},
      {FCU_INJECT_LO, 0, 64, 32},
  };
  return places[field];
}

}  // namespace

void RegisterCopies::reset() {
  for (auto &field : copies_)
    for (auto &copy : field) copy = Copy{};
}

int RegisterCopies::width(int field) { return field >= 0 && field < FIELDS ? place(field).width : 0; }

bool RegisterCopies::upset(int copy, int field, int index) {
  if (copy < 0 || copy > 1 || index < -1 || index >= width(field)) return false;
  Copy &c = copies_[size_t(field)][size_t(copy)];
  if (index >= 0 && !c.flips.erase(index)) c.flips.insert(index);
  c.parity_off = !c.parity_off;
  return true;
}

// A write reloads the written bits of both copies and sets each parity from
// that copy's contents, so bits held inverted elsewhere in the field stay.
void RegisterCopies::written(uint32_t addr) {
  for (int field = 0; field < FIELDS; ++field) {
    const FieldPlace &p = place(field);
    int first = 0, last = p.width;
    if (p.per_register) {
      if (addr < p.addr || addr >= p.addr + 4 * uint32_t(p.width / p.per_register)) continue;
      first = int((addr - p.addr) / 4) * p.per_register;
      last  = first + p.per_register;
    } else if (addr != p.addr) {
      continue;
    }
    for (auto &copy : copies_[size_t(field)]) {
      copy.flips.erase(copy.flips.lower_bound(first), copy.flips.lower_bound(last));
      copy.parity_off = false;
    }
  }
}

int RegisterCopies::settle() {
  int repaired = 0;
  for (auto &field : copies_) {
    if (field[0].parity_off == field[1].parity_off) continue;
    int good    = field[0].parity_off ? 1 : 0;
    field[1 - good] = field[good];
    ++repaired;
  }
  return repaired;
}

bool RegisterCopies::error() const {
  for (const auto &field : copies_)
    if (field[0].flips != field[1].flips || field[0].parity_off || field[1].parity_off) return true;
  return false;
}

bool RegisterCopies::locate(int field, int index, uint32_t &addr, int &bit) {
  if (field < 0 || field >= FIELD_SELECT || index < 0 || index >= width(field)) return false;
  const FieldPlace &p = place(field);
  addr                = p.addr;
  bit                 = p.shift + index;
  if (field == 12) {
    addr = p.addr + 4 * uint32_t(index / 24);
    bit  = 4 * (index % 24 / 3) + index % 3;
  } else if (p.per_register) {
    addr = p.addr + 4 * uint32_t(index / p.per_register);
    bit  = index % p.per_register;
  }
  return true;
}

Reaction RegisterModel::reaction(int source) const {
  uint32_t word = value(reg::FCU_REACT + 4 * uint32_t(source / 8));
  uint32_t r    = (word >> (4 * (source % 8))) & 7;
  return r > 4 ? REACT_FAILSTOP : Reaction(r);
}

bool RegisterModel::injected(int source) const {
  uint32_t word = value(source < 32 ? reg::FCU_INJECT_LO : reg::FCU_INJECT_HI);
  return word >> (source % 32) & 1;
}

bool RegisterModel::in_ni_region(uint64_t addr) const {
  uint32_t enables = value(reg::REGION_EN);
  uint64_t page    = addr >> 12;
  for (uint32_t n = 0; n < 8; ++n)
    if ((enables >> n & 1) && page >= value(reg::REGION_BASE + 4 * n) &&
        page <= value(reg::REGION_LIMIT + 4 * n))
      return true;
  return false;
}

FaultOutcome expected_outcome(const RegisterModel &regs, uint64_t status) {
  FaultOutcome o;
  for (int s = 0; s < NUM_SRC; ++s) {
    if (!(status >> s & 1)) continue;
    switch (regs.reaction(s)) {
      case REACT_IRQ: o.irq = true; break;
      case REACT_NMI: o.nmi = true; break;
      case REACT_RECOVER: o.recover = true; break;
      case REACT_FAILSTOP: o.failstop = o.nmi = true; break;
      default: break;
    }
  }
  return o;
}

// ----------------------------------------------------------------------------
// Register copies
// ----------------------------------------------------------------------------
void RegCopyModel::reset() {
  for (int c = 0; c < 2; ++c) {
    flipped_[size_t(c)].clear();
    parity_flip_[size_t(c)] = false;
  }
}

void RegCopyModel::flip(int copy, int index) {
  if (index < 0) {
    parity_flip_[size_t(copy)] = !parity_flip_[size_t(copy)];
    return;
  }
  std::set<int> &bits = flipped_[size_t(copy)];
  if (!bits.erase(index)) bits.insert(index);
}

bool RegCopyModel::parity_bad(int copy) const {
  return ((flipped_[size_t(copy)].size() & 1) != 0) != parity_flip_[size_t(copy)];
}

CopyState RegCopyModel::settle() {
  if (!differ()) return CopyState::EQUAL;
  bool bad0 = parity_bad(0), bad1 = parity_bad(1);
  if (bad0 == bad1) return CopyState::UNRESOLVED;
  int good = bad0 ? 1 : 0;
  flipped_[size_t(1 - good)]     = flipped_[size_t(good)];
  parity_flip_[size_t(1 - good)] = parity_flip_[size_t(good)];
  return CopyState::CORRECTED;
}

// ----------------------------------------------------------------------------
// Release checker
// ----------------------------------------------------------------------------
void ReleaseChecker::error(uint64_t cycle, const std::string &text) {
  if (errors_.size() < 32) errors_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void ReleaseChecker::reset() {
  for (int c = 0; c < 2; ++c) {
    writes_[c].clear();
    reads_[c].clear();
    read_dropped_[c].clear();
    w_index_[c] = 0;
  }
  next_write_   = 0;
  next_read_    = 0;
  windows_busy_ = 0;
  sys_w_active_ = false;
  sys_aw_pending_.clear();
  sys_w_early_.clear();
  commits_ = 0;
  mismatch_seen_ = false;
  failstop_      = false;
}

void ReleaseChecker::resync() {
  uint64_t commits = commits_;
  reset();
  commits_ = commits;
}

void ReleaseChecker::core_aw(int core, const AxiAx &ax, uint64_t cycle, bool ni) {
  WriteRecord w;
  w.ax    = ax;
  w.epoch = commits_;
  w.cycle = cycle;
  w.ni    = ni;
  writes_[core].push_back(w);
}

void ReleaseChecker::core_w(int core, const AxiW &w) {
  auto &list = writes_[core];
  if (w_index_[core] >= list.size()) return;
  list[w_index_[core]].beats.push_back(w);
  if (w.last) w_index_[core]++;
}

void ReleaseChecker::core_ar(int core, const AxiAx &ax, uint64_t cycle) {
  reads_[core].push_back(ax);
  read_dropped_[core].push_back(false);
  (void)cycle;
}

// The open epoch is dropped. Reads not yet sent may never be sent. Both
// cores' records are padded to one length, so that the transfers of the
// restarted program pair up again. The padding waits until core 1 has made
// its last handshakes of the dropped epoch, because a pad placed before them
// would pair core 0's last read with a pad.
void ReleaseChecker::discard(bool pad_records) {
  for (int c = 0; c < 2; ++c) {
    // A non-idempotent write may still leave once its beats compared clean.
    for (size_t i = next_write_; i < writes_[c].size(); ++i)
      if (writes_[c][i].epoch >= commits_ && (!writes_[c][i].ni || !identical(i))) writes_[c][i].discarded = true;
    for (size_t i = next_read_; i < reads_[c].size(); ++i) read_dropped_[c][i] = true;
  }
  if (!pad_records) return;
  WriteRecord pad;
  pad.discarded = true;
  pad.ax.len    = 0xff;
  while (writes_[0].size() < writes_[1].size()) writes_[0].push_back(pad);
  while (writes_[1].size() < writes_[0].size()) writes_[1].push_back(pad);
  for (int c = 0; c < 2; ++c) {
    w_index_[c] = writes_[c].size();
    while (reads_[c].size() < reads_[1 - c].size()) {
      reads_[c].push_back(pad.ax);
      read_dropped_[c].push_back(true);
    }
  }
}

bool ReleaseChecker::identical(size_t i) const {
  if (i >= writes_[0].size() || i >= writes_[1].size()) return false;
  const WriteRecord &a = writes_[0][i], &b = writes_[1][i];
  if (a.ax != b.ax || a.beats.size() != b.beats.size()) return false;
  for (size_t n = 0; n < a.beats.size(); ++n)
    if (!(a.beats[n] == b.beats[n])) return false;
  return true;
}

// Lock mode gives no exclusive access, so an exclusive core access leaves
// as a normal one and is matched to its record apart from AxLOCK.
void ReleaseChecker::sys_aw(const AxiAx &ax, uint64_t cycle) {
  if (ax.lock) error(cycle, "system write with AWLOCK 1 in lock mode: " + to_string(ax));
  auto same = [&](const AxiAx &core_ax) {
    AxiAx a = ax;
    a.lock  = core_ax.lock;
    return a == core_ax;
  };
  const auto &list = writes_[0];
  size_t i         = next_write_;
  // Writes of a discarded epoch never leave, and writes made after a
  // mismatch may not. A rerun after a recovery repeats the discarded writes.
  while (i < list.size() &&
         (list[i].discarded || (!same(list[i].ax) && mismatch_seen_ && list[i].cycle + 8 >= first_mismatch_)))
    ++i;
  if (i >= list.size() || !same(list[i].ax)) {
    error(cycle, "system write " + to_string(ax) + " matches no compared core write" +
                     (next_write_ < list.size() ? ", next is " + to_string(list[next_write_].ax) : ""));
    return;
  }
  if (list[i].discarded) error(cycle, "write of a discarded epoch left: " + to_string(ax));
  if (!identical(i)) error(cycle, "write left that the cores did not produce identically: " + to_string(ax));
  if (!list[i].ni && list[i].epoch >= commits_)
    error(cycle, "write left before its epoch closed: " + to_string(ax) + " epoch " +
                     std::to_string(list[i].epoch) + ", committed " + std::to_string(commits_));
  sys_aw_pending_.push_back(i);
  next_write_ = i + 1;
  released_++;
  while (!sys_w_early_.empty() && (sys_w_active_ || !sys_aw_pending_.empty())) {
    AxiW early = sys_w_early_.front();
    sys_w_early_.pop_front();
    sys_beat(early, cycle);
  }
}

// AXI4 lets W beats run ahead of their AW, so they wait here for it.
void ReleaseChecker::sys_w(const AxiW &w, uint64_t cycle) {
  if ((!sys_w_active_ && sys_aw_pending_.empty()) || !sys_w_early_.empty()) {
    sys_w_early_.push_back(w);
    return;
  }
  sys_beat(w, cycle);
}

void ReleaseChecker::sys_beat(const AxiW &w, uint64_t cycle) {
  if (!sys_w_active_) {
    sys_w_record_ = sys_aw_pending_.front();
    sys_aw_pending_.pop_front();
    sys_w_active_ = true;
    sys_w_beat_   = 0;
  }
  const WriteRecord &rec = writes_[0][sys_w_record_];
  if (sys_w_beat_ < rec.beats.size()) {
    const AxiW &e = rec.beats[sys_w_beat_];
    if (w.strb == 0 && e.strb == 0) {
      if (w.last != e.last) error(cycle, "write beat " + std::to_string(sys_w_beat_) + " of " + to_string(rec.ax) +
                                             " differs from the compared beat");
    } else if (w.strb == 0) {
      zero_strobe_beats_++;
      if (!failstop_ && !mismatch_seen_) error(cycle, "zero-strobe beat with no fault: " + to_string(rec.ax));
    } else if (w.strb != e.strb || ((w.data ^ e.data) & strobe_mask(e.strb)) || w.last != e.last) {
      error(cycle, "write beat " + std::to_string(sys_w_beat_) + " of " + to_string(rec.ax) +
                       " differs from the compared beat");
    }
  }
  sys_w_beat_++;
  if (w.last) {
    if (sys_w_beat_ != rec.beats.size())
      error(cycle, "system burst of " + std::to_string(sys_w_beat_) + " beats, the core wrote " +
                       std::to_string(rec.beats.size()));
    sys_w_active_ = false;
  }
}

// In lock mode a system read carries the number of its merge window as its
// ID, so the ID is checked against the windows in use, not the core's ID.
void ReleaseChecker::sys_ar(const AxiAx &sys_ax, uint64_t cycle) {
  if (sys_ax.id > 7) error(cycle, "system read ID " + std::to_string(sys_ax.id) + " is not a merge window");
  if (windows_busy_ >> (sys_ax.id & 7) & 1)
    error(cycle, "system read ID " + std::to_string(sys_ax.id) + " reused while its read is outstanding");
  windows_busy_ |= uint8_t(1u << (sys_ax.id & 7));
  if (sys_ax.lock) error(cycle, "system read with ARLOCK 1 in lock mode: " + to_string(sys_ax));
  const auto &list = reads_[0];
  auto same = [&](const AxiAx &core_ax) {
    AxiAx a = sys_ax;
    a.id    = core_ax.id;
    a.lock  = core_ax.lock;
    return a == core_ax;
  };
  size_t i = next_read_;
  while (i < list.size() && !same(list[i]) && (mismatch_seen_ || read_dropped_[0][i])) ++i;
  // A dropped read that the restarted program makes again is matched to
  // the new record, because a dropped read that leaves does so before the
  // recovery ends and so before the new record exists.
  if (i < list.size() && read_dropped_[0][i]) {
    size_t j = i + 1;
    while (j < list.size() && read_dropped_[0][j]) ++j;
    if (j < list.size() && same(list[j]) && list[j] == list[i]) i = j;
  }
  AxiAx ax = sys_ax;
  if (i < list.size()) {
    ax.id   = list[i].id;
    ax.lock = list[i].lock;
  }
  if (i >= list.size() || list[i] != ax) {
    error(cycle, "system read " + to_string(ax) + " matches no compared core read" +
                     (next_read_ < list.size() ? ", next is " + to_string(list[next_read_]) : ""));
    return;
  }
  if (i >= reads_[1].size() || reads_[1][i] != ax)
    error(cycle, "read left that the cores did not produce identically: " + to_string(ax));
  next_read_ = i + 1;
}

size_t ReleaseChecker::unreleased() const {
  size_t count = sys_w_active_ || !sys_aw_pending_.empty() || !sys_w_early_.empty() ? 1 : 0;
  for (size_t i = next_write_; i < writes_[0].size(); ++i) {
    const WriteRecord &w = writes_[0][i];
    if (!w.discarded && (w.ni || w.epoch < commits_)) count++;
  }
  return count;
}

void ReleaseChecker::final_check() {
  if (mismatch_seen_) return;
  for (size_t i = next_write_; i < writes_[0].size(); ++i) {
    const WriteRecord &w = writes_[0][i];
    if (!w.discarded && (w.ni || w.epoch < commits_))
      error(0, "committed write never left: " + to_string(w.ax));
  }
  if (sys_w_active_ || !sys_aw_pending_.empty()) error(0, "system write left without all its beats");
  if (!sys_w_early_.empty()) error(0, "system write beats left without an address");
}

// ----------------------------------------------------------------------------
// Request lines to the cores
// ----------------------------------------------------------------------------
namespace {

std::string line_text(const RequestLines &l) {
  char text[64];
  std::snprintf(text, sizeof text, "debug %d irq 0x%016llx hold %d", int(l.dbg), (unsigned long long)l.irq,
                int(l.hold));
  return text;
}

}  // namespace

void LineChecker::error(uint64_t cycle, const std::string &text) {
  if (errors_.size() < 16) errors_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void LineChecker::check(uint64_t cycle, int core, const RequestLines &seen, const RequestLines &want,
                        const char *row) {
  if (seen != want)
    error(cycle, "core " + std::to_string(core) + " lines " + line_text(seen) + ", expected " + line_text(want) +
                     " (" + row + ")");
}

// The hold-off is high from the discard cycle to the resume pulse that ends
// the recovery and falls in the next cycle. When the open epoch had taken a
// non-idempotent access, its repeat is due after the recovery, and the
// hold-off may then fall at any cycle from the resume to 16 cycles after the
// repeat's handshake, but never rises again before the next discard. Core 1's lock-mode lines are checked from 64 cycles after the
// reset, when the start-up restart has taken the skew. The lock exit is
// told from a plain commit by the clear row in the cycle after it, and a
// lock entry may show either mode's row until the cores resume in lock mode.
// The hold-off rises in the cycle after a recovery starts and falls in the
// cycle after the resume that ends it. When a non-idempotent access waits in
// the replay slot for its repeat, the hold-off stays high, across the close
// that the repeat starts, until core 0's address handshake of the repeat, and
// falls within REPEAT_LIMIT cycles of it. A lock exit's commit ends it.
void LineChecker::hold_step(const LineSample &s, uint64_t cycle) {
  constexpr uint64_t REPEAT_LIMIT = 16;
  if (s.ni_sent || (s.ni_taken && awaiting_ && resumed_)) slot_held_ = true;
  if (s.discard) {
    if (hold_ == Hold::LOW) holdoffs_++;
    hold_     = Hold::HELD;
    awaiting_ = slot_held_;
    resumed_  = false;
    holdoff_  = true;
    return;
  }
  bool waiting = hold_ == Hold::HELD && awaiting_;
  if (s.commit) slot_held_ = false;
  if (s.commit && (!waiting || mode_ == Mode::EXIT)) hold_ = Hold::LOW;
  switch (hold_) {
    case Hold::LOW: break;
    case Hold::HELD:
      if (!awaiting_) {
        if (resumed_) hold_ = Hold::LOW;
        if (s.resume) resumed_ = true;
      } else {
        if (resumed_ && s.ni_taken) {
          hold_         = Hold::FREE;
          repeat_cycle_ = cycle;
        }
        if (s.resume) resumed_ = true;
      }
      break;
    case Hold::FREE:
      if (!s.hold_out[0] || cycle > repeat_cycle_ + REPEAT_LIMIT) hold_ = Hold::LOW;
      break;
  }
  holdoff_ = hold_ == Hold::HELD || (hold_ == Hold::FREE && s.hold_out[0]);
}

void LineChecker::sample(const LineSample &s, uint64_t cycle) {
  std::array<RequestLines, 2> seen;
  for (int c = 0; c < 2; ++c) seen[c] = {s.irq_out[c], s.dbg_out[c], s.hold_out[c]};

  // Block reset
  if (!s.rst_n) {
    if (seen[0] != RequestLines()) error(cycle, "core 0 request lines high during the block reset");
    if (since_reset_ == 0 && !core0_.empty() && seen[1] != RequestLines())
      error(cycle, "core 1 request lines high during the block reset");
    since_reset_ = 0;
    holdoff_     = false;
    hold_        = Hold::LOW;
    slot_held_   = false;
    awaiting_    = false;
    mode_        = Mode::LOCK;
    source_      = 0;
    core0_.clear();
    core0_.push_back(RequestLines());
    fallen_irq_ = 0;
    fallen_dbg_ = false;
    recent_irq_ = 0;
    recent_dbg_ = false;
    return;
  }
  since_reset_++;

  // Lines low since the last commit. The commit cycle still shows the old
  // record and starts the new one, and each record is widened by a cycle at
  // either end.
  uint64_t low_irq   = ~s.irq_in[source_];
  bool     low_dbg   = !s.dbg_in[source_];
  uint64_t shown_irq = fallen_irq_ | low_irq;
  bool     shown_dbg = fallen_dbg_ || low_dbg;
  if (s.commit) {
    fallen_irq_ = recent_irq_ | low_irq;
    fallen_dbg_ = recent_dbg_ || low_dbg;
  } else {
    fallen_irq_ = shown_irq;
    fallen_dbg_ = shown_dbg;
  }
  recent_irq_ = low_irq;
  recent_dbg_ = low_dbg;

  hold_step(s, cycle);

  // Mode
  bool exit_commit = mode_ == Mode::EXIT && cycle == last_commit_ + 1;
  if (s.commit) last_commit_ = cycle;
  switch (mode_) {
    case Mode::LOCK:
      if (s.split_req) mode_ = Mode::EXIT;
      break;
    case Mode::SPLIT:
      if (!s.split_req) {
        mode_            = Mode::ENTRY;
        entry_source_    = s.lock_src;
        entry_committed_ = false;
      }
      break;
    case Mode::ENTRY:
      if (s.commit) entry_committed_ = true;
      if (entry_committed_ && s.resume) {
        mode_   = Mode::LOCK;
        source_ = entry_source_;
      }
      break;
    case Mode::CLEAR:
      if (s.resume) {
        if (cycle - clear_start_ < 5)
          error(cycle, "lock-exit clear window of " + std::to_string(cycle - clear_start_) + " cycles");
        mode_ = Mode::SPLIT;
      }
      break;
    default: break;
  }

  const RequestLines clear_row{0, false, true};
  int  other = 1 - source_;
  if (exit_commit && seen[other] == clear_row) {
    mode_        = Mode::CLEAR;
    clear_start_ = cycle;
    clear_windows_++;
  }

  RequestLines lock_row{s.irq_in[source_], s.dbg_in[source_], holdoff_};
  // While the hold-off is high a line that was low since the last commit may
  // be shown low, so that the restored cores clear its taken flag.
  if (holdoff_) {
    lock_row.irq &= ~(shown_irq & ~seen[0].irq);
    if (shown_dbg && !seen[0].dbg) lock_row.dbg = false;
  }
  std::array<RequestLines, 2> split_row;
  for (int c = 0; c < 2; ++c) split_row[c] = {s.irq_in[c], s.dbg_in[c], false};

  // Core 0, whose lock-mode row also feeds core 1's skew line
  bool clear0 = mode_ == Mode::CLEAR && other == 0;
  core0_.push_back(clear0 ? lock_row : seen[0]);
  while (core0_.size() > size_t(skew_) + 1) core0_.pop_front();
  switch (mode_) {
    case Mode::LOCK:
    case Mode::EXIT: check(cycle, 0, seen[0], lock_row, "lock mode"); break;
    case Mode::CLEAR:
      check(cycle, 0, seen[0], clear0 ? clear_row : lock_row, clear0 ? "exit clear" : "lock mode");
      break;
    case Mode::SPLIT: check(cycle, 0, seen[0], split_row[0], "split mode"); break;
    case Mode::ENTRY: {
      // A recovery after the entry's commit raises the hold-off in lock mode
      RequestLines entry_row{s.irq_in[entry_source_], s.dbg_in[entry_source_], holdoff_ && entry_committed_};
      if (seen[0] != entry_row) check(cycle, 0, seen[0], split_row[0], "lock entry");
      break;
    }
  }

  // Core 1
  bool skewed = since_reset_ > 64 && core0_.size() == size_t(skew_) + 1;
  const RequestLines &late = core0_.front();
  switch (mode_) {
    case Mode::LOCK:
    case Mode::EXIT:
      if (skewed) check(cycle, 1, seen[1], late, "core 0's lines S cycles earlier");
      break;
    case Mode::CLEAR:
      if (other == 1)
        check(cycle, 1, seen[1], clear_row, "exit clear");
      else if (skewed)
        check(cycle, 1, seen[1], late, "core 0's lock-mode lines S cycles earlier");
      break;
    case Mode::SPLIT: check(cycle, 1, seen[1], split_row[1], "split mode"); break;
    case Mode::ENTRY:
      if (seen[1] != late) check(cycle, 1, seen[1], split_row[1], "lock entry");
      break;
  }
}

// ----------------------------------------------------------------------------
// Fault count
// ----------------------------------------------------------------------------
void FaultPolicyModel::configure(uint32_t policy) {
  fail_count_   = policy & 0x7;
  clear_epochs_ = policy >> 8 & 0xff;
}

void FaultPolicyModel::reset() {
  count_      = 0;
  clean_      = 0;
  recoveries_ = 0;
  failstop_   = false;
}

bool FaultPolicyModel::recover(bool lock_mode) {
  if (failstop_) return false;
  if (!lock_mode || count_ + 1 >= fail_count_) {
    failstop_ = true;
    return false;
  }
  count_++;
  clean_ = 0;
  recoveries_++;
  return true;
}

void FaultPolicyModel::commit() {
  if (failstop_) return;
  if (++clean_ >= clear_epochs_) count_ = 0;
}

// ----------------------------------------------------------------------------
// Coprocessor checker
// ----------------------------------------------------------------------------
void CopChecker::error(uint64_t cycle, const std::string &text) {
  if (errors_.size() < 32) errors_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void CopChecker::reset() {
  for (int core = 0; core < 3; ++core) core_reset(core);
}

void CopChecker::core_reset(int core) {
  lost_ += owed_[size_t(core)].size();
  to_cop_[size_t(core)].clear();
  to_core_[size_t(core)].clear();
  owed_[size_t(core)].clear();
}

void CopChecker::core_request(int core, const CopRequest &request, uint64_t cycle) {
  to_cop_[size_t(core)].push_back({request, cycle});
}

void CopChecker::cop_request(int core, const CopRequest &request, uint64_t cycle) {
  auto &queue = to_cop_[size_t(core)];
  std::string who = "coprocessor " + std::to_string(core);
  if (queue.empty()) {
    error(cycle, who + " took " + to_string(request) + ", which core " + std::to_string(core) + " never made");
    return;
  }
  const auto &next = queue.front();
  if (next.value != request)
    error(cycle, who + " took " + to_string(request) + ", core " + std::to_string(core) + " made " +
                     to_string(next.value) + " next");
  else if (cycle <= next.cycle)
    error(cycle, who + " took " + to_string(request) + " in the cycle of its handshake with the core");
  queue.pop_front();
  requests_++;
}

void CopChecker::cop_result(int core, const CopResult &result, uint64_t cycle) {
  to_core_[size_t(core)].push_back({result, cycle});
}

void CopChecker::core_result(int core, const CopResult &result, uint64_t cycle) {
  std::string who   = "core " + std::to_string(core);
  auto       &queue = to_core_[size_t(core)];
  if (queue.empty()) {
    error(cycle, who + " got " + to_string(result) + ", which its coprocessor never returned");
  } else {
    const auto &next = queue.front();
    if (next.value != result)
      error(cycle, who + " got " + to_string(result) + ", its coprocessor returned " + to_string(next.value) +
                       " next");
    else if (cycle <= next.cycle)
      error(cycle, who + " got " + to_string(result) + " in the cycle in which its coprocessor returned it");
    queue.pop_front();
  }

  auto &owed = owed_[size_t(core)];
  auto  it   = owed.find(result.tag);
  if (it == owed.end()) {
    error(cycle, who + " got a coprocessor result for tag " + std::to_string(result.tag) +
                     ", which it has not outstanding");
    return;
  }
  CopResult want = cop_function(it->second);
  if (result != want) {
    wrong_++;
    if (!expect_wrong_)
      error(cycle, who + " got " + to_string(result) + " for " + to_string(it->second) + ", expected " +
                       to_string(want));
  }
  owed.erase(it);
  results_++;
}

void CopChecker::core_issue(int core, const CopRequest &request, uint64_t cycle) {
  auto &owed = owed_[size_t(core)];
  if (owed.count(request.tag))
    error(cycle, "core " + std::to_string(core) + " reused tag " + std::to_string(request.tag) +
                     " while it was outstanding");
  owed[request.tag] = request;
}

void CopChecker::final_check(uint64_t cycle) {
  for (int core = 0; core < 3; ++core) {
    std::string who = std::to_string(core);
    if (!to_cop_[size_t(core)].empty())
      error(cycle, std::to_string(to_cop_[size_t(core)].size()) + " requests of core " + who +
                       " never reached coprocessor " + who);
    if (!to_core_[size_t(core)].empty())
      error(cycle, std::to_string(to_core_[size_t(core)].size()) + " results of coprocessor " + who +
                       " never reached core " + who);
    if (!owed_[size_t(core)].empty())
      error(cycle, "core " + who + " still owed " + std::to_string(owed_[size_t(core)].size()) +
                       " coprocessor results at the end");
  }
}

}  // namespace hwd
