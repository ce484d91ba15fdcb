// ============================================================================
// core_model.cpp  Seeded program model of one core
// ============================================================================

#include "core_model.h"

#include <cstdio>

namespace hwd {

uint32_t default_footprint = 512;

namespace {

constexpr int SCRATCH_WORDS = STATE_WORDS - CoreModel::SCRATCH;
constexpr int COP_WORDS     = STATE_WORDS - CoreModel::COP_CTRL;

constexpr uint8_t COP_CODES[3] = {COP_ADD, COP_MUL, COP_XROT};

uint64_t pack_ax(const AxiAx &ax) {
  return (ax.addr & 0xffffffffffull) | uint64_t(ax.len & 15) << 40 | uint64_t(ax.size & 7) << 44 |
         uint64_t(ax.burst & 3) << 47 | uint64_t(ax.id & 15) << 49 | 1ull << 63;
}

AxiAx unpack_ax(uint64_t word) {
  AxiAx ax;
  ax.addr  = word & 0xffffffffffull;
  ax.len   = (word >> 40) & 15;
  ax.size  = (word >> 44) & 7;
  ax.burst = (word >> 47) & 3;
  ax.id    = (word >> 49) & 15;
  return ax;
}

uint8_t byte_of(const uint64_t *words, int index) { return uint8_t(words[index / 8] >> (8 * (index % 8))); }

void set_byte(uint64_t *words, int index, uint8_t value) {
  int shift        = 8 * (index % 8);
  words[index / 8] = (words[index / 8] & ~(0xffull << shift)) | uint64_t(value) << shift;
}

uint64_t rotl(uint64_t x, int n) { return n ? (x << n) | (x >> (64 - n)) : x; }

}  // namespace

// ----------------------------------------------------------------------------
// Construction and reset
// ----------------------------------------------------------------------------
CoreModel::CoreModel(const ProgramConfig &config) : config_(config) {
  if (config_.script) engine_ = std::make_unique<ScriptEngine>(*config_.script);
  // A footprint no larger than the hot set keeps half of its words cold.
  if (config_.hot_words >= config_.cold_words) config_.hot_words = config_.cold_words / 2;
  reset_state();
}

void CoreModel::reset_state() {
  for (int i = 0; i < STATE_WORDS; ++i) state_[i] = 0;
  for (int r = 1; r < 32; ++r) state_[REGS + r] = mix64(config_.seed * 131 + r);
  for (int s = 0; s < scratch_words(); ++s) state_[SCRATCH + s] = mix64(config_.seed * 977 + s + 1000);
}

int CoreModel::scratch_words() const { return config_.cop_pm ? SCRATCH_WORDS - COP_WORDS : SCRATCH_WORDS; }

void CoreModel::flip_state(int word, int bit) { state_[word & 255] ^= 1ull << (bit & 63); }

uint32_t CoreModel::readback_words() const {
  return config_.cold_words + NUM_IRQ + (config_.debug_words ? DEBUG_WORDS : 0);
}

// ----------------------------------------------------------------------------
// Program decode
// ----------------------------------------------------------------------------
CoreModel::Op CoreModel::decode(uint64_t pc) const {
  Op op;

  // TCM words are written before any operation reads them, because their
  // contents after power-up are not defined.
  uint64_t init = config_.init_tcm ? readback_words() : 0;
  if (pc < init) {
    op.kind = Kind::TSTORE;
    op.addr = pc < config_.cold_words ? pc : IRQ_TCM_BASE + (pc - config_.cold_words);
    op.rs1  = 0;
    return op;
  }
  pc -= init;

  if (pc >= config_.ops) {
    uint64_t rb = pc - config_.ops;
    if (rb == 0) {
      op.kind = Kind::FLUSH;
    } else if (config_.readback && rb - 1 < readback_words()) {
      uint64_t n = rb - 1;
      op.kind    = Kind::TLOAD;
      op.addr    = n < config_.cold_words ? n : IRQ_TCM_BASE + (n - config_.cold_words);
      op.rd      = 1 + int(n % 31);
    } else {
      op.kind = Kind::DONE;
    }
    return op;
  }

  uint64_t h = mix64(config_.seed * 0x100000001b3ull ^ mix64(pc));
  op.rd      = 1 + int((h >> 10) % 31);
  op.rs1     = int((h >> 15) & 31);
  op.rs2     = int((h >> 20) & 31);
  op.imm     = mix64(h ^ 0xabcdef);
  uint32_t r = uint32_t(h % 1000);
  uint32_t sel     = uint32_t(h >> 25);
  uint64_t where   = h >> 33;
  bool     to_tcm  = (sel % 16) < config_.tcm_16ths;
  bool     hot     = ((sel >> 4) % 16) < config_.hot_16ths;
  uint32_t word    = hot ? uint32_t(where % config_.hot_words)
                         : config_.hot_words + uint32_t(where % (config_.cold_words - config_.hot_words));
  uint8_t  read_id = config_.single_id ? 0 : uint8_t((h >> 45) & 15);

  uint32_t bound = config_.load_pm;
  if (r < bound) {
    if (to_tcm) {
      op.kind = Kind::TLOAD;
      op.addr = word;
    } else {
      op.kind    = Kind::SLOAD;
      op.addr    = MEM_BASE + (where % (config_.load_span / 8)) * 8;
      op.ax.id   = read_id;
      if (config_.bstore_pm && ((h >> 40) & 3) == 0) {
        op.ax.size = uint8_t((h >> 42) % 3);
        op.addr += (h >> 44) & 7 & ~((1ull << op.ax.size) - 1);
      }
      op.ax.addr = op.addr;
    }
    return op;
  }
  bound += config_.store_pm;
  if (r < bound) {
    if (to_tcm) {
      op.kind = Kind::TSTORE;
      op.addr = word;
      if (config_.bstore_pm && ((h >> 40) & 3) == 0) op.strb = uint8_t(1 + (h >> 42) % 255);
    } else {
      op.kind = Kind::SSTORE;
    }
    return op;
  }
  bound += config_.device_pm;
  if (r < bound) {
    op.kind    = (sel % 3) < 2 ? Kind::DLOAD : Kind::DSTORE;
    op.addr    = DEV_BASE + (where % 32) * 8;
    op.ax.addr = op.addr;
    op.ax.id   = read_id;
    return op;
  }
  bound += config_.error_pm;
  if (r < bound) {
    // Loads and stores use separate words, because a load of a word whose
    // store is still held gets the held bytes, and after the release the
    // error target's data.
    op.kind    = (sel % 2) ? Kind::DLOAD : Kind::DSTORE;
    op.addr    = ((sel >> 1) & 1 ? ERR_BASE : DECERR_ADDR) + (where % 16) * 8 + (op.kind == Kind::DSTORE ? 128 : 0);
    op.ax.addr = op.addr;
    op.ax.id   = read_id;
    return op;
  }
  bound += config_.ni_pm;
  if (r < bound) {
    op.kind    = (sel % 3) < 2 ? Kind::NLOAD : Kind::NSTORE;
    op.addr    = NIDEV_BASE + (where % 8) * 8;
    op.ax.addr = op.addr;
    op.ax.id   = read_id;
    return op;
  }
  bound += config_.bload_pm;
  if (r < bound) {
    op.kind   = Kind::BLOAD;
    op.bursts = 1 + int(sel % 8);
    return op;
  }
  bound += config_.bstore_pm;
  if (r < bound) {
    op.kind        = Kind::BSTORE;
    uint64_t span  = config_.store_span / 8 - 16;
    op.ax.addr     = MEM_BASE + (where % span) * 8;
    switch (sel % 3) {
      case 0:
        op.ax.size = uint8_t((sel >> 2) % 3);
        op.ax.addr += (sel >> 4) & 7 & ~((1u << op.ax.size) - 1);
        // At most 64 bytes from the start of a 128-byte block, so no 4 KiB crossing
        if (config_.narrow_bursts) {
          op.ax.len  = uint8_t((sel >> 7) % 16);
          op.ax.addr = (op.ax.addr & ~0x7full) | (op.ax.addr & 7);
        }
        break;
      case 1:
        op.ax.burst = BURST_WRAP;
        op.ax.len   = ((sel >> 2) & 1) ? 7 : 3;
        break;
      default:
        op.ax.burst = BURST_FIXED;
        op.ax.len   = uint8_t(1 + (sel >> 2) % 3);
        break;
    }
    return op;
  }
  bound += config_.flush_pm;
  if (r < bound) {
    op.kind = Kind::FLUSH;
    return op;
  }
  bound += config_.cop_pm;
  if (r < bound) {
    op.kind  = Kind::COP;
    uint32_t pick = (sel >> 3) % 8;
    op.imm   = pick < config_.cop_fail_8ths ? COP_FAIL : COP_CODES[(sel >> 6) % 3];
    return op;
  }
  op.kind = Kind::REG;
  return op;
}

AxiAx CoreModel::bload_burst(const Op &op, int index) const {
  uint64_t h = mix64(op.imm + uint64_t(index) * 0x51);
  AxiAx    ax;
  ax.id   = config_.single_id ? 0 : uint8_t((h >> 40) & 15);
  ax.addr = MEM_BASE + ((h >> 16) % (config_.load_span / 8 - 16)) * 8;
  switch (h % 3) {
    case 0:
      ax.len = uint8_t((h >> 8) % 16);
      ax.addr &= ~0x7full;
      if (config_.narrow_bursts && ((h >> 50) & 1)) {
        ax.size = uint8_t((h >> 51) % 3);
        ax.addr += (h >> 53) & 7 & ~((1ull << ax.size) - 1);
      }
      break;
    case 1:
      ax.burst = BURST_FIXED;
      ax.len   = uint8_t((h >> 8) % 4);
      break;
    default: {
      static const uint8_t lens[4] = {1, 3, 7, 15};
      ax.burst = BURST_WRAP;
      ax.len   = lens[(h >> 8) % 4];
      break;
    }
  }
  return ax;
}

// ----------------------------------------------------------------------------
// Store gather buffer and write queue
// ----------------------------------------------------------------------------
bool CoreModel::gather_valid() const { return state_[GATHER] >> 63; }
uint64_t CoreModel::gather_addr() const { return state_[GATHER] & 0xffffffffffull; }
int CoreModel::gather_count() const { return int((state_[GATHER] >> 48) & 31); }
int CoreModel::queue_count() const { return int((state_[QUEUE_CTRL] >> 8) & 7); }
int CoreModel::queue_head() const { return int(state_[QUEUE_CTRL] & 3); }

AxiAx CoreModel::entry_ax(int slot) const { return unpack_ax(state_[QUEUE + slot * ENTRY_WORDS]); }

void CoreModel::entry_beat(int slot, int beat, uint64_t &data, uint8_t &strb) const {
  const uint64_t *entry = &state_[QUEUE + slot * ENTRY_WORDS];
  strb                  = byte_of(entry + 1, beat);
  data                  = entry[3 + beat];
}

bool CoreModel::push_entry(const AxiAx &ax, const uint64_t *data, const uint8_t *strb) {
  int count = queue_count();
  if (count >= QUEUE_DEPTH) return false;
  int       slot  = (queue_head() + count) % QUEUE_DEPTH;
  uint64_t *entry = &state_[QUEUE + slot * ENTRY_WORDS];
  AxiAx     tagged = ax;
  tagged.id        = config_.single_id ? 0 : uint8_t(state_[WR_SEQ] & 7);
  state_[WR_SEQ]++;
  entry[0] = pack_ax(tagged);
  entry[1] = entry[2] = 0;
  for (int b = 0; b < MAX_BEATS; ++b) {
    entry[3 + b] = b <= ax.len ? data[b] : 0;
    set_byte(entry + 1, b, b <= ax.len ? strb[b] : 0);
  }
  entry[19]          = 0;
  state_[QUEUE_CTRL] = uint64_t(queue_head()) | uint64_t(count + 1) << 8;
  return true;
}

void CoreModel::pop_entry() {
  int slot = queue_head();
  for (int i = 0; i < ENTRY_WORDS; ++i) state_[QUEUE + slot * ENTRY_WORDS + i] = 0;
  state_[QUEUE_CTRL] = uint64_t((slot + 1) % QUEUE_DEPTH) | uint64_t(queue_count() - 1) << 8;
}

bool CoreModel::flush_gather() {
  if (!gather_valid()) return true;
  AxiAx ax;
  ax.addr = gather_addr();
  ax.len  = uint8_t(gather_count() - 1);
  uint8_t strb[MAX_BEATS];
  for (int b = 0; b < MAX_BEATS; ++b) strb[b] = byte_of(&state_[GATHER + 1], b);
  if (!push_entry(ax, &state_[GATHER + 3], strb)) return false;
  for (int i = 0; i < 19; ++i) state_[GATHER + i] = 0;
  return true;
}

bool CoreModel::write_pending_overlap(uint64_t first, uint64_t last) const {
  if (gather_valid() &&
      ranges_overlap(first, last, gather_addr(), gather_addr() + 8 * uint64_t(gather_count()) - 1))
    return true;
  for (int i = 0; i < queue_count(); ++i) {
    uint64_t a, b;
    burst_range(entry_ax((queue_head() + i) % QUEUE_DEPTH), a, b);
    if (ranges_overlap(first, last, a, b)) return true;
  }
  for (const auto &w : writes_)
    if (ranges_overlap(first, last, w.first, w.last)) return true;
  return false;
}

// ----------------------------------------------------------------------------
// Cycle
// ----------------------------------------------------------------------------
bool CoreModel::idle_bus() const {
  return !tcm_read_pending_ && reads_.empty() && !w_active_ && writes_.empty() && !load_waiting_ &&
         cop_outstanding() == 0 && (!engine_ || engine_->idle());
}

bool CoreModel::finished() const {
  return decode(state_[PC]).kind == Kind::DONE && state_[IRQ_ACTIVE] == 0 && idle_bus() &&
         queue_count() == 0 && !gather_valid() && !aw_presented_;
}

void CoreModel::error(const std::string &text) {
  if (errors_.size() < 32) errors_.push_back("cycle " + std::to_string(cycles_) + ": " + text);
}

void CoreModel::record_load(uint64_t addr, uint64_t value, uint8_t resp) {
  loads_.push_back({state_[PC], addr, value, resp});
}

void CoreModel::retire(uint64_t value, const Op &op) {
  if (op.rd) state_[REGS + op.rd] = rotl(state_[REGS + op.rd], 1) ^ value;
  state_[PC]++;
}

void CoreModel::step(const CoreIn &in) {
  cycles_++;
  if (!in.rst_n) {
    in_reset_ = true;
    reset_state();
    mode_             = Mode::RUN;
    presented_        = false;
    tcm_read_pending_ = false;
    aw_presented_     = false;
    w_active_         = false;
    load_waiting_     = false;
    saving_           = false;
    save_done_        = false;
    restore_count_    = 0;
    writes_.clear();
    reads_.clear();
    if (engine_) engine_->reset();
    out_ = CoreOut();
    return;
  }
  if (in_reset_) {
    in_reset_    = false;
    since_reset_ = 0;
    ready_state_ = mix64(config_.seed ^ 0x7265616479ull);
    mode_        = in.halt_req ? Mode::HALTED : Mode::RUN;
    compute_out(in);
    return;
  }
  since_reset_++;
  ready_state_ = mix64(ready_state_);
  run_cycles_++;
  if (mode_ != Mode::RUN) stall_cycles_++;

  apply_hold(in);
  if (engine_) {
    // The script owns the AXI port, so the program sees none of its handshakes.
    engine_->handshakes(out_, in, cycles_ - 1);
    CoreIn own   = in;
    own.aw_ready = own.w_ready = own.ar_ready = own.b_valid = own.r_valid = false;
    handle_responses(own);
  } else {
    handle_responses(in);
  }

  // Halt and resume
  if (mode_ == Mode::RUN && in.halt_req) mode_ = Mode::HALTING;
  if (mode_ == Mode::HALTING && idle_bus()) mode_ = Mode::HALTED;
  if (mode_ == Mode::HALTED && !saving_ && in.resume) mode_ = Mode::RUN;

  // Save stream
  if (mode_ == Mode::HALTED && in.save_req && !saving_ && !save_done_) {
    saving_     = true;
    save_index_ = 0;
  }
  if (!in.save_req && !saving_) save_done_ = false;

  execute(in);
  compute_out(in);
}

// Taken flags under the request hold
// The clear reaches restore words taken in earlier cycles, so it runs before
// this cycle's restore word is stored.
void CoreModel::apply_hold(const CoreIn &in) {
  if (!in.irq_hold) return;
  state_[IRQ_PREV] &= in.irq;
  if (!in.dbg_req) state_[DEBUG] &= ~1ull;
  if (restore_count_ > IRQ_PREV) restore_buffer_[IRQ_PREV] &= in.irq;
  if (restore_count_ > DEBUG && !in.dbg_req) restore_buffer_[DEBUG] &= ~1ull;
}

void CoreModel::handle_responses(const CoreIn &in) {
  // TCM read data of the previous cycle
  if (tcm_read_pending_) {
    tcm_read_pending_ = false;
    record_load(tcm_read_op_.addr, in.tcm_rdata, in.tcm_err ? RESP_SLVERR : RESP_OKAY);
    retire(in.tcm_rdata, tcm_read_op_);
  }

  bool transfer = false;

  // TCM request
  if (out_.tcm_req && in.tcm_ready) {
    transfer   = true;
    presented_ = false;
    Op op      = state_[IRQ_ACTIVE] ? Op() : decode(state_[PC]);
    if (state_[IRQ_ACTIVE] == DEBUG_ACTIVE) {
      uint64_t step = (state_[DEBUG] >> 8) & 0xff;
      if (step + 1 < DEBUG_WORDS) {
        state_[DEBUG] = (state_[DEBUG] & ~(0xffull << 8)) | (step + 1) << 8;
      } else {
        state_[DEBUG]      = ((state_[DEBUG] >> 16) + 1) << 16 | (state_[DEBUG] & 1);
        state_[IRQ_ACTIVE] = 0;
      }
    } else if (state_[IRQ_ACTIVE]) {
      state_[IRQ_COUNT]++;
      state_[IRQ_ACTIVE] = 0;
    } else if (out_.tcm_we) {
      state_[PC]++;
    } else {
      tcm_read_pending_ = true;
      tcm_read_op_      = op;
    }
  }

  // Write address and data
  if (out_.aw_valid && in.aw_ready) {
    transfer      = true;
    aw_presented_ = false;
    w_active_     = true;
    w_beat_       = 0;
    w_ax_         = entry_ax(queue_head());
  }
  if (out_.w_valid && in.w_ready) {
    if (++w_beat_ > w_ax_.len) {
      Outstanding o{w_ax_.id, 0, 0, 0, 0, 0};
      burst_range(w_ax_, o.first, o.last);
      writes_.push_back(o);
      pop_entry();
      w_active_ = false;
    }
  }
  if (out_.b_ready && in.b_valid) {
    bool found = false;
    for (auto it = writes_.begin(); it != writes_.end(); ++it)
      if (it->id == in.b_id) {
        write_responses_.push_back({it->first, in.b_resp});
        writes_.erase(it);
        found = true;
        break;
      }
    if (!found) error("B with ID " + std::to_string(in.b_id) + " and no write outstanding");
  }

  // Read address and data
  if (out_.ar_valid && in.ar_ready) {
    transfer   = true;
    presented_ = false;
    Op op      = decode(state_[PC]);
    Outstanding o{out_.ar.id, 0, 0, out_.ar.len + 1, 0, 0};
    burst_range(out_.ar, o.first, o.last);
    if (op.kind == Kind::BLOAD) {
      o.index = int(state_[BL_ISSUED]);
      state_[BL_ISSUED]++;
    } else {
      load_waiting_ = true;
      load_op_      = op;
    }
    reads_.push_back(o);
  }
  if (out_.r_ready && in.r_valid) {
    auto it = reads_.begin();
    while (it != reads_.end() && it->id != in.r_id) ++it;
    if (it == reads_.end()) {
      error("R with ID " + std::to_string(in.r_id) + " and no read outstanding");
    } else {
      int  beat = it->received++;
      bool last = it->received == it->beats;
      if (in.r_last != last) error("RLAST wrong on beat " + std::to_string(beat));
      Op op = decode(state_[PC]);
      if (op.kind == Kind::BLOAD) {
        // Bytes outside the lanes of a narrow beat are not defined.
        uint64_t data = in.r_data & strobe_mask(beat_lanes(bload_burst(op, it->index), beat));
        state_[BL_ACC] += data * (2 * uint64_t(it->index * 16 + beat) + 1) + in.r_resp;
        if (last) state_[BL_DONE]++;
      } else if (last) {
        uint64_t value = in.r_data;
        if (load_op_.ax.size < 3) {
          unsigned shift = 8 * unsigned(load_op_.ax.addr & 7);
          value          = (value >> shift) & ((1ull << (8u << load_op_.ax.size)) - 1);
        }
        record_load(load_op_.addr, value, in.r_resp);
        retire(value ^ in.r_resp, load_op_);
        load_waiting_ = false;
      }
      if (last) reads_.erase(it);
    }
  }

  // Coprocessor request and result
  if (out_.cop_valid && in.cop_ready) {
    transfer       = true;
    presented_     = false;
    Op       op    = decode(state_[PC]);
    uint64_t ctrl  = state_[COP_CTRL];
    int      tag   = out_.cop.tag;
    if (op.kind != Kind::COP || (ctrl >> (32 + tag) & 1)) error("coprocessor handshake with no request to make");
    // The result that the tag held last is folded in now, at a fixed point
    // of the program, so the run does not depend on when it arrived.
    if (ctrl >> (40 + tag) & 1) {
      uint64_t err = ctrl >> (48 + tag) & 1;
      if (op.rd) state_[REGS + op.rd] = rotl(state_[REGS + op.rd], 1) ^ state_[COP_RESULT + tag] ^ err;
      ctrl &= ~(1ull << (40 + tag) | 1ull << (48 + tag));
    }
    ctrl |= 1ull << (32 + tag);
    ctrl = (ctrl & ~0xffffffffull) | ((ctrl + 1) & 0xffffffffull);
    state_[COP_CTRL] = ctrl;
    state_[PC]++;
    cop_issued_++;
  }
  if (out_.cop_rready && in.cop_rvalid) {
    int      tag  = in.cop_result.tag & (COP_TAGS - 1);
    uint64_t ctrl = state_[COP_CTRL];
    if (!(ctrl >> (32 + tag) & 1)) {
      error("coprocessor result with tag " + std::to_string(tag) + " and no request outstanding");
    } else {
      state_[COP_RESULT + tag] = in.cop_result.data;
      ctrl &= ~(1ull << (32 + tag) | 1ull << (48 + tag));
      ctrl |= 1ull << (40 + tag) | uint64_t(in.cop_result.err) << (48 + tag);
      state_[COP_CTRL] = ctrl;
    }
  }

  if (transfer && saving_) error("transfer accepted while the save stream runs");

  // Save and restore streams
  if (out_.save_valid && in.save_ready) {
    if (++save_index_ == STATE_WORDS) {
      saving_    = false;
      save_done_ = true;
    }
  }
  if (out_.rest_ready && in.rest_valid) {
    if (restore_count_ < STATE_WORDS) restore_buffer_[restore_count_] = in.rest_data;
    restore_count_++;
    if (in.rest_last) {
      if (restore_count_ == STATE_WORDS)
        state_ = restore_buffer_;
      else
        reset_state();
      restore_count_ = 0;
      presented_     = false;
      aw_presented_  = false;
    }
  }
}

void CoreModel::execute(const CoreIn &in) {
  // Write address of the queue head
  if (mode_ == Mode::RUN && !aw_presented_ && !w_active_ && queue_count() > 0 &&
      writes_.size() < MAX_WRITES)
    aw_presented_ = true;

  if (mode_ != Mode::RUN || presented_ || tcm_read_pending_ || load_waiting_) return;

  // Interrupt entry at an operation boundary, masked while the TCM is
  // initialized so that no handler write is overwritten
  uint64_t prev    = state_[IRQ_PREV] & in.irq;
  uint64_t rising  = in.irq & ~prev;
  bool     enabled = !config_.init_tcm || state_[PC] >= readback_words();
  state_[IRQ_PREV] = prev;
  if (!in.dbg_req) state_[DEBUG] &= ~1ull;
  bool debug_rising = in.dbg_req && !(state_[DEBUG] & 1);
  bool boundary     = !in.irq_hold && enabled && state_[IRQ_ACTIVE] == 0 && state_[BL_ISSUED] == 0;

  // The debug request wins over every interrupt line.
  if (boundary && debug_rising) {
    state_[IRQ_ACTIVE] = DEBUG_ACTIVE;
    state_[DEBUG]      = (state_[DEBUG] & ~(0xffull << 8)) | 1;
    return;
  }
  if (boundary && rising) {
    int line = __builtin_ctzll(rising);
    state_[IRQ_ACTIVE] = uint64_t(line) + 1;
    state_[IRQ_PREV] |= 1ull << line;
    return;
  }
  if (state_[IRQ_ACTIVE]) {
    presented_ = true;
    return;
  }

  uint64_t  pc = state_[PC];
  Op        op = decode(pc);
  uint64_t *reg = &state_[REGS];
  reg[0]        = 0;
  uint64_t a = reg[op.rs1], b = reg[op.rs2];

  switch (op.kind) {
    case Kind::REG: {
      uint64_t &slot = state_[SCRATCH + op.imm % uint64_t(scratch_words())];
      switch ((op.imm >> 8) % 6) {
        case 0: reg[op.rd] += a + b + (op.imm >> 20); break;
        case 1: reg[op.rd] ^= a ^ rotl(b, int(op.imm >> 14) & 63); break;
        case 2: reg[op.rd] = reg[op.rd] * (b | 1) + a; break;
        case 3: reg[op.rd] ^= slot ^ a; break;
        case 4: slot += a ^ b; break;
        default: reg[op.rd] += (a >> 7) + slot; break;
      }
      reg[0] = 0;
      state_[PC]++;
      break;
    }
    case Kind::SSTORE: {
      uint64_t addr = MEM_BASE + state_[SYS_PTR];
      bool append   = gather_valid() && addr == gather_addr() + 8 * uint64_t(gather_count()) &&
                    (addr & 0x7f) != 0;
      if (!append) {
        if (!flush_gather()) break;
        state_[GATHER] = addr | 1ull << 63;
      }
      int n = gather_count();
      state_[GATHER + 3 + n] = a + pc;
      set_byte(&state_[GATHER + 1], n, 0xff);
      state_[GATHER] = (state_[GATHER] & ~(31ull << 48)) | uint64_t(n + 1) << 48;
      state_[SYS_PTR] = (state_[SYS_PTR] + 8) % config_.store_span;
      if (n + 1 == MAX_BEATS) flush_gather();
      state_[PC]++;
      break;
    }
    case Kind::DSTORE:
    case Kind::NSTORE:
    case Kind::BSTORE: {
      if (!flush_gather() || queue_count() >= QUEUE_DEPTH) break;
      AxiAx    ax = op.kind == Kind::BSTORE ? op.ax : AxiAx();
      uint64_t data[MAX_BEATS];
      uint8_t  strb[MAX_BEATS];
      if (op.kind != Kind::BSTORE) ax.addr = op.addr;
      for (int n = 0; n <= ax.len; ++n) {
        data[n] = mix64(a + uint64_t(n)) ^ pc;
        strb[n] = beat_lanes(ax, n);
        if (config_.sparse_strobes && op.kind == Kind::BSTORE) {
          uint8_t kept = strb[n] & uint8_t(mix64(data[n]) >> 17);
          if (kept) strb[n] = kept;
        }
      }
      push_entry(ax, data, strb);
      state_[PC]++;
      break;
    }
    case Kind::FLUSH:
      if (flush_gather() && queue_count() == 0 && !w_active_ && writes_.empty() && !aw_presented_)
        state_[PC]++;
      break;
    case Kind::TLOAD:
    case Kind::TSTORE:
      presented_ = true;
      break;
    case Kind::SLOAD:
    case Kind::DLOAD:
    case Kind::NLOAD: {
      uint64_t first = op.addr & ~7ull, last = first + 7;
      // A non-idempotent read waits for every write to its device, because
      // the device counts accesses in the order they arrive.
      if (op.kind == Kind::NLOAD) {
        first = NIDEV_BASE;
        last  = NIDEV_BASE + NIDEV_SIZE - 1;
      }
      if (write_pending_overlap(first, last)) {
        flush_gather();
        break;
      }
      presented_ = true;
      break;
    }
    case Kind::BLOAD: {
      int issued = int(state_[BL_ISSUED]);
      if (issued == op.bursts) {
        if (int(state_[BL_DONE]) == op.bursts) {
          reg[op.rd] = rotl(reg[op.rd], 1) ^ state_[BL_ACC];
          record_load(bload_burst(op, 0).addr, state_[BL_ACC], 0);
          state_[BL_ISSUED] = state_[BL_DONE] = state_[BL_ACC] = 0;
          state_[PC]++;
        }
        break;
      }
      if (reads_.size() >= MAX_READS) break;
      uint64_t first, last;
      burst_range(bload_burst(op, issued), first, last);
      if (write_pending_overlap(first, last)) {
        flush_gather();
        break;
      }
      presented_ = true;
      break;
    }
    case Kind::COP:
      // A tag is used again only after its result has come back.
      if (state_[COP_CTRL] >> (32 + (state_[COP_CTRL] & (COP_TAGS - 1))) & 1) break;
      presented_ = true;
      break;
    case Kind::DONE:
    case Kind::IRQ: break;
  }
}

CopRequest CoreModel::cop_request(const Op &op) const {
  CopRequest r;
  r.op    = uint8_t(op.imm);
  r.tag   = uint8_t(state_[COP_CTRL] & (COP_TAGS - 1));
  r.src_a = op.rs1 ? state_[REGS + op.rs1] : 0;
  r.src_b = op.rs2 ? state_[REGS + op.rs2] : 0;
  return r;
}

void CoreModel::compute_out(const CoreIn &in) {
  (void)in;
  CoreOut o;
  o.halted = mode_ == Mode::HALTED;

  if (presented_) {
    if (state_[IRQ_ACTIVE] == DEBUG_ACTIVE) {
      uint64_t step = (state_[DEBUG] >> 8) & 0xff;
      o.tcm_req     = true;
      o.tcm_we      = true;
      o.tcm_addr    = uint16_t(DEBUG_TCM_BASE + step);
      o.tcm_wdata   = DEBUG_MAGIC | (state_[DEBUG] >> 16) << 8 | step;
      o.tcm_wstrb   = 0xff;
    } else if (state_[IRQ_ACTIVE]) {
      uint64_t line = state_[IRQ_ACTIVE] - 1;
      o.tcm_req     = true;
      o.tcm_we      = true;
      o.tcm_addr    = uint16_t(IRQ_TCM_BASE + line);
      o.tcm_wdata   = IRQ_MAGIC | line;
      o.tcm_wstrb   = 0xff;
    } else {
      Op op = decode(state_[PC]);
      switch (op.kind) {
        case Kind::TLOAD:
        case Kind::TSTORE:
          o.tcm_req  = true;
          o.tcm_we   = op.kind == Kind::TSTORE;
          o.tcm_addr = uint16_t(op.addr);
          if (o.tcm_we) {
            o.tcm_wdata = state_[REGS + op.rs1] ^ (state_[PC] * 0x9e3779b97f4a7c15ull);
            o.tcm_wstrb = op.strb;
          }
          break;
        case Kind::BLOAD:
          o.ar_valid = true;
          o.ar       = bload_burst(op, int(state_[BL_ISSUED]));
          break;
        case Kind::COP:
          o.cop_valid = true;
          o.cop       = cop_request(op);
          break;
        default:
          o.ar_valid = true;
          o.ar       = op.ax;
          break;
      }
    }
  }

  if (aw_presented_) {
    o.aw_valid = true;
    o.aw       = entry_ax(queue_head());
  }
  if (w_active_) {
    o.w_valid = true;
    entry_beat(queue_head(), w_beat_, o.w.data, o.w.strb);
    o.w.last = w_beat_ == w_ax_.len;
  }

  // Drops come from the core's own generator, so core 1 repeats core 0's
  // choices exactly one skew later.
  bool drop  = config_.ready_drop_pm && ready_state_ % 1000 < config_.ready_drop_pm;
  bool ready = (!config_.backpressure || (mix64(since_reset_ ^ config_.seed) & 3) != 0) && !drop;
  o.b_ready  = ready;
  o.r_ready  = ready;
  o.cop_rready = config_.cop_pm && ready;

  if (saving_) {
    o.save_valid = true;
    o.save_data  = state_[save_index_];
    o.save_last  = save_index_ == STATE_WORDS - 1;
  }
  o.rest_ready = mode_ == Mode::HALTED && !saving_ && !drop;
  if (engine_) {
    engine_->present(o, mode_ == Mode::RUN);
    if (!engine_->ready()) o.b_ready = o.r_ready = false;
  }
  out_ = o;
}

// ----------------------------------------------------------------------------
// Output bit flips
// ----------------------------------------------------------------------------
namespace {

struct Field {
  const char *name;
  int width;
};

void flip_ax(AxiAx &ax, int bit) {
  if (bit < 4) ax.qos ^= uint8_t(1 << bit);
  else if ((bit -= 4) < 3) ax.prot ^= uint8_t(1 << bit);
  else if ((bit -= 3) < 4) ax.cache ^= uint8_t(1 << bit);
  else if ((bit -= 4) < 1) ax.lock ^= 1;
  else if ((bit -= 1) < 2) ax.burst ^= uint8_t(1 << bit);
  else if ((bit -= 2) < 3) ax.size ^= uint8_t(1 << bit);
  else if ((bit -= 3) < 8) ax.len ^= uint8_t(1 << bit);
  else if ((bit -= 8) < 40) ax.addr ^= 1ull << bit;
  else ax.id ^= uint8_t(1 << (bit - 40));
}

}  // namespace

// Bit 0 is rest_ready, the least significant bit of core_out_t.
std::string flip_core_out(CoreOut &o, int bit) {
  if (bit < 1) { o.rest_ready = !o.rest_ready; return "rest_ready"; }
  bit -= 1;
  if (bit < 1) { o.save_last = !o.save_last; return "save.last"; }
  bit -= 1;
  if (bit < 64) { o.save_data ^= 1ull << bit; return "save.data[" + std::to_string(bit) + "]"; }
  bit -= 64;
  if (bit < 1) { o.save_valid = !o.save_valid; return "save.valid"; }
  bit -= 1;
  if (bit < 1) { o.halted = !o.halted; return "halted"; }
  bit -= 1;
  if (bit < 8) { o.tcm_wstrb ^= uint8_t(1 << bit); return "tcm.wstrb[" + std::to_string(bit) + "]"; }
  bit -= 8;
  if (bit < 64) { o.tcm_wdata ^= 1ull << bit; return "tcm.wdata[" + std::to_string(bit) + "]"; }
  bit -= 64;
  if (bit < 14) { o.tcm_addr ^= uint16_t(1 << bit); return "tcm.addr[" + std::to_string(bit) + "]"; }
  bit -= 14;
  if (bit < 1) { o.tcm_we = !o.tcm_we; return "tcm.we"; }
  bit -= 1;
  if (bit < 1) { o.tcm_req = !o.tcm_req; return "tcm.req"; }
  bit -= 1;
  if (bit < 1) { o.r_ready = !o.r_ready; return "axi.r_ready"; }
  bit -= 1;
  if (bit < 1) { o.ar_valid = !o.ar_valid; return "axi.ar_valid"; }
  bit -= 1;
  if (bit < 69) { flip_ax(o.ar, bit); return "axi.ar[" + std::to_string(bit) + "]"; }
  bit -= 69;
  if (bit < 1) { o.b_ready = !o.b_ready; return "axi.b_ready"; }
  bit -= 1;
  if (bit < 1) { o.w_valid = !o.w_valid; return "axi.w_valid"; }
  bit -= 1;
  if (bit < 1) { o.w.last = !o.w.last; return "axi.w.last"; }
  bit -= 1;
  if (bit < 8) { o.w.strb ^= uint8_t(1 << bit); return "axi.w.strb[" + std::to_string(bit) + "]"; }
  bit -= 8;
  if (bit < 64) { o.w.data ^= 1ull << bit; return "axi.w.data[" + std::to_string(bit) + "]"; }
  bit -= 64;
  if (bit < 1) { o.aw_valid = !o.aw_valid; return "axi.aw_valid"; }
  bit -= 1;
  flip_ax(o.aw, bit);
  return "axi.aw[" + std::to_string(bit) + "]";
}

}  // namespace hwd
