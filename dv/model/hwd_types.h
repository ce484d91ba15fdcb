// ============================================================================
// hwd_types.h  Port bundles, AXI burst rules and memory images
// ============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

namespace hwd {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int STATE_WORDS   = 256;
constexpr int TCM_WORDS     = 16384;
constexpr int UNDO_ENTRIES  = 512;
constexpr int MAX_BEATS     = 16;
constexpr int MAX_READS     = 8;
constexpr int MAX_WRITES    = 8;
constexpr int NUM_IRQ       = 64;
constexpr int NUM_SRC       = 64;
constexpr int NUM_EXT_ALARM = 32;

constexpr uint8_t BURST_FIXED = 0;
constexpr uint8_t BURST_INCR  = 1;
constexpr uint8_t BURST_WRAP  = 2;

constexpr uint8_t RESP_OKAY   = 0;
constexpr uint8_t RESP_EXOKAY = 1;
constexpr uint8_t RESP_SLVERR = 2;
constexpr uint8_t RESP_DECERR = 3;

// ----------------------------------------------------------------------------
// System address map of the testbench
// ----------------------------------------------------------------------------
constexpr uint64_t MEM_BASE    = 0x0080000000ull;
constexpr uint64_t MEM_SIZE    = 0x0000100000ull;
constexpr uint64_t DEV_BASE    = 0x0040000000ull;
constexpr uint64_t DEV_SIZE    = 0x0000001000ull;
constexpr uint64_t NIDEV_BASE  = 0x0050000000ull;
constexpr uint64_t NIDEV_SIZE  = 0x0000001000ull;
constexpr uint64_t ERR_BASE    = 0x0060000000ull;
constexpr uint64_t ERR_SIZE    = 0x0000001000ull;
constexpr uint64_t DECERR_ADDR = 0x0070000000ull;

enum class Target { MEMORY, DEVICE, NI_DEVICE, SLVERR, DECERR };

inline Target decode_target(uint64_t addr) {
  if (addr >= MEM_BASE && addr < MEM_BASE + MEM_SIZE) return Target::MEMORY;
  if (addr >= DEV_BASE && addr < DEV_BASE + DEV_SIZE) return Target::DEVICE;
  if (addr >= NIDEV_BASE && addr < NIDEV_BASE + NIDEV_SIZE) return Target::NI_DEVICE;
  if (addr >= ERR_BASE && addr < ERR_BASE + ERR_SIZE) return Target::SLVERR;
  return Target::DECERR;
}

// ----------------------------------------------------------------------------
// AXI payloads
// ----------------------------------------------------------------------------
struct AxiAx {
  uint8_t  id    = 0;
  uint64_t addr  = 0;
  uint8_t  len   = 0;
  uint8_t  size  = 3;
  uint8_t  burst = BURST_INCR;
  uint8_t  lock  = 0;
  uint8_t  cache = 0;
  uint8_t  prot  = 0;
  uint8_t  qos   = 0;

  bool operator==(const AxiAx &o) const {
    return id == o.id && addr == o.addr && len == o.len && size == o.size && burst == o.burst &&
           lock == o.lock && cache == o.cache && prot == o.prot && qos == o.qos;
  }
  bool operator!=(const AxiAx &o) const { return !(*this == o); }
};

struct AxiW {
  uint64_t data = 0;
  uint8_t  strb = 0;
  bool     last = false;
  bool operator==(const AxiW &o) const { return data == o.data && strb == o.strb && last == o.last; }
};

std::string to_string(const AxiAx &ax);

// Address of beat n of a burst (AXI4 A3.4.1)
inline uint64_t beat_address(const AxiAx &ax, int beat) {
  uint64_t bytes   = 1ull << ax.size;
  uint64_t aligned = ax.addr & ~(bytes - 1);
  switch (ax.burst) {
    case BURST_FIXED: return ax.addr;
    case BURST_WRAP: {
      uint64_t total = bytes * (uint64_t(ax.len) + 1);
      uint64_t base  = ax.addr & ~(total - 1);
      return base + ((aligned - base + uint64_t(beat) * bytes) % total);
    }
    default: return beat == 0 ? ax.addr : aligned + uint64_t(beat) * bytes;
  }
}

// Byte lanes that beat n may carry
inline uint8_t beat_lanes(const AxiAx &ax, int beat) {
  uint64_t a     = beat_address(ax, beat);
  uint64_t bytes = 1ull << ax.size;
  uint64_t lo    = a & 7;
  uint64_t hi    = ((a & ~(bytes - 1)) & 7) + bytes;
  uint8_t  mask  = 0;
  for (uint64_t b = lo; b < hi && b < 8; ++b) mask |= uint8_t(1u << b);
  return mask;
}

// Byte range [first, last] that a burst touches
inline void burst_range(const AxiAx &ax, uint64_t &first, uint64_t &last) {
  first = ~0ull;
  last  = 0;
  for (int n = 0; n <= ax.len; ++n) {
    uint64_t a = beat_address(ax, n);
    first      = std::min<uint64_t>(first, a & ~7ull);
    last       = std::max<uint64_t>(last, (a & ~7ull) + 7);
  }
}

inline bool ranges_overlap(uint64_t a0, uint64_t a1, uint64_t b0, uint64_t b1) {
  return a0 <= b1 && b0 <= a1;
}

inline uint64_t strobe_mask(uint8_t strb) {
  uint64_t m = 0;
  for (int b = 0; b < 8; ++b)
    if (strb >> b & 1) m |= 0xffull << (8 * b);
  return m;
}

// ----------------------------------------------------------------------------
// Manager and subordinate signals of one AXI4 port
// ----------------------------------------------------------------------------
struct AxiReq {
  AxiAx aw;
  bool  aw_valid = false;
  AxiW  w;
  bool  w_valid = false;
  bool  b_ready = false;
  AxiAx ar;
  bool  ar_valid = false;
  bool  r_ready  = false;
};

struct AxiRsp {
  bool     aw_ready = false;
  bool     w_ready  = false;
  bool     b_valid  = false;
  uint8_t  b_id     = 0;
  uint8_t  b_resp   = 0;
  bool     ar_ready = false;
  bool     r_valid  = false;
  uint8_t  r_id     = 0;
  uint64_t r_data   = 0;
  uint8_t  r_resp   = 0;
  bool     r_last   = false;
};

// ----------------------------------------------------------------------------
// Coprocessor request and its function
// ----------------------------------------------------------------------------
struct CopRequest {
  uint8_t  op  = 0;
  uint8_t  tag = 0;
  uint64_t src_a = 0;
  uint64_t src_b = 0;

  bool operator==(const CopRequest &o) const {
    return op == o.op && tag == o.tag && src_a == o.src_a && src_b == o.src_b;
  }
  bool operator!=(const CopRequest &o) const { return !(*this == o); }
};

struct CopResult {
  uint8_t  tag  = 0;
  uint64_t data = 0;
  bool     err  = false;

  bool operator==(const CopResult &o) const { return tag == o.tag && data == o.data && err == o.err; }
  bool operator!=(const CopResult &o) const { return !(*this == o); }
};

// Operation codes of the testbench coprocessor, every other code gives the
// error flag
constexpr uint8_t COP_ADD  = 0x11;
constexpr uint8_t COP_MUL  = 0x2a;
constexpr uint8_t COP_XROT = 0xc4;
constexpr uint8_t COP_FAIL = 0x97;
constexpr int     COP_TAGS = 8;

inline CopResult cop_function(const CopRequest &r) {
  CopResult out;
  out.tag = r.tag;
  switch (r.op) {
    case COP_ADD: out.data = r.src_a + r.src_b; break;
    case COP_MUL: out.data = r.src_a * r.src_b; break;
    case COP_XROT: {
      int n    = int(r.src_a & 63);
      out.data = r.src_a ^ (n ? (r.src_b << n) | (r.src_b >> (64 - n)) : r.src_b);
      break;
    }
    default:
      out.data = ~r.src_a;
      out.err  = true;
      break;
  }
  return out;
}

std::string to_string(const CopRequest &r);
std::string to_string(const CopResult &r);

// ----------------------------------------------------------------------------
// Core port bundles (field order of core_out_t, most significant first)
// ----------------------------------------------------------------------------
struct CoreOut {
  AxiAx    aw;
  bool     aw_valid = false;
  AxiW     w;
  bool     w_valid  = false;
  bool     b_ready  = false;
  AxiAx    ar;
  bool     ar_valid = false;
  bool     r_ready  = false;
  bool     tcm_req  = false;
  bool     tcm_we   = false;
  uint16_t tcm_addr = 0;
  uint64_t tcm_wdata = 0;
  uint8_t  tcm_wstrb = 0;
  bool     halted   = false;
  bool     save_valid = false;
  uint64_t save_data  = 0;
  bool     save_last  = false;
  bool     rest_ready = false;
  // Coprocessor port, outside the bit order above
  bool       cop_valid  = false;
  CopRequest cop;
  bool       cop_rready = false;
};

struct CoreIn {
  bool     aw_ready = false;
  bool     w_ready  = false;
  bool     b_valid  = false;
  uint8_t  b_id     = 0;
  uint8_t  b_resp   = 0;
  bool     ar_ready = false;
  bool     r_valid  = false;
  uint8_t  r_id     = 0;
  uint64_t r_data   = 0;
  uint8_t  r_resp   = 0;
  bool     r_last   = false;
  bool     tcm_ready = false;
  uint64_t tcm_rdata = 0;
  bool     tcm_err   = false;
  uint64_t irq       = 0;
  bool     dbg_req   = false;
  bool     irq_hold  = false;
  bool     halt_req  = false;
  bool     resume    = false;
  bool     rst_n     = false;
  bool     save_req  = false;
  bool     save_ready = false;
  bool     rest_valid = false;
  uint64_t rest_data  = 0;
  bool     rest_last  = false;
  bool      cop_ready  = false;
  bool      cop_rvalid = false;
  CopResult cop_result;
};

inline AxiReq axi_req(const CoreOut &o) {
  AxiReq r;
  r.aw = o.aw; r.aw_valid = o.aw_valid; r.w = o.w; r.w_valid = o.w_valid; r.b_ready = o.b_ready;
  r.ar = o.ar; r.ar_valid = o.ar_valid; r.r_ready = o.r_ready;
  return r;
}

inline void apply_rsp(CoreIn &in, const AxiRsp &r) {
  in.aw_ready = r.aw_ready; in.w_ready = r.w_ready; in.b_valid = r.b_valid; in.b_id = r.b_id;
  in.b_resp = r.b_resp; in.ar_ready = r.ar_ready; in.r_valid = r.r_valid; in.r_id = r.r_id;
  in.r_data = r.r_data; in.r_resp = r.r_resp; in.r_last = r.r_last;
}

// Width of core_out_t and the field that holds a given bit
constexpr int CORE_OUT_W = 372;
std::string flip_core_out(CoreOut &out, int bit);

// ----------------------------------------------------------------------------
// Sparse memory image with a seeded background
// ----------------------------------------------------------------------------
class MemoryImage {
 public:
  explicit MemoryImage(uint64_t background = 0) : background_(background) {}

  uint64_t initial(uint64_t word_addr) const {
    if (background_ == 0) return 0;
    uint64_t x = word_addr * 0x9e3779b97f4a7c15ull ^ background_;
    x ^= x >> 29;
    x *= 0xbf58476d1ce4e5b9ull;
    return x ^ (x >> 32);
  }
  uint64_t read(uint64_t addr) const {
    auto it = words_.find(addr >> 3);
    return it == words_.end() ? initial(addr >> 3) : it->second;
  }
  void write(uint64_t addr, uint64_t data, uint8_t strb) {
    uint64_t m   = strobe_mask(strb);
    uint64_t old = read(addr);
    words_[addr >> 3] = (old & ~m) | (data & m);
  }
  void clear() { words_.clear(); }
  const std::unordered_map<uint64_t, uint64_t> &words() const { return words_; }

  // Addresses where two images differ
  std::vector<uint64_t> differences(const MemoryImage &other, size_t limit = 8) const;

 private:
  uint64_t background_;
  std::unordered_map<uint64_t, uint64_t> words_;
};

// ----------------------------------------------------------------------------
// Deterministic hashing
// ----------------------------------------------------------------------------
inline uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

class Random {
 public:
  explicit Random(uint64_t seed) : state_(mix64(seed ^ 0x5eed)) {}
  uint64_t next() { return state_ = mix64(state_); }
  uint32_t below(uint32_t n) { return n ? uint32_t(next() % n) : 0; }
  bool chance(double p) { return double(next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

}  // namespace hwd
