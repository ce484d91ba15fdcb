// ============================================================================
// secded.h  Hsiao SECDED code over TCM data and address
// ============================================================================

#pragma once

#include <array>
#include <cstdint>

namespace hwd {

constexpr int SECDED_DATA_W = 64;
constexpr int SECDED_ADDR_W = 48;
constexpr int TCM_CODE_W    = 72;

enum class SecdedResult { CLEAN, DATA_BIT, CHECK_BIT, DOUBLE };

// ----------------------------------------------------------------------------
// Columns of the parity-check matrix
// ----------------------------------------------------------------------------
struct SecdedColumns {
  std::array<uint8_t, SECDED_DATA_W> data{};
  std::array<uint8_t, SECDED_ADDR_W> addr{};

  SecdedColumns() {
    int next = 0;
    for (int v = 0; v < 256; ++v)
      if (__builtin_popcount(unsigned(v)) == 3) data[size_t(next++)] = uint8_t(v);
    for (int k = 0; k < 8; ++k) data[size_t(56 + k)] = uint8_t((0x1fu << k | 0x1fu >> (8 - k)) & 0xffu);
    next = 0;
    for (int v = 0; v < 256; ++v) {
      if (__builtin_popcount(unsigned(v)) != 5) continue;
      bool rotation = false;
      for (int k = 56; k < 64; ++k) rotation |= data[size_t(k)] == v;
      if (!rotation) addr[size_t(next++)] = uint8_t(v);
    }
  }
};

inline const SecdedColumns &secded_columns() {
  static const SecdedColumns columns;
  return columns;
}

// ----------------------------------------------------------------------------
// Encode and classify
// ----------------------------------------------------------------------------
inline uint8_t secded_check(uint64_t data, uint64_t addr) {
  const SecdedColumns &c = secded_columns();
  uint8_t check          = 0;
  for (int i = 0; i < SECDED_DATA_W; ++i)
    if (data >> i & 1) check ^= c.data[size_t(i)];
  for (int i = 0; i < SECDED_ADDR_W; ++i)
    if (addr >> i & 1) check ^= c.addr[size_t(i)];
  return check;
}

// Corrects data in place for a single data-bit error
inline SecdedResult secded_decode(uint64_t &data, uint8_t check, uint64_t addr) {
  uint8_t syndrome = uint8_t(check ^ secded_check(data, addr));
  if (syndrome == 0) return SecdedResult::CLEAN;
  if (__builtin_popcount(syndrome) == 1) return SecdedResult::CHECK_BIT;
  const SecdedColumns &c = secded_columns();
  for (int i = 0; i < SECDED_DATA_W; ++i)
    if (c.data[size_t(i)] == syndrome) {
      data ^= 1ull << i;
      return SecdedResult::DATA_BIT;
    }
  return SecdedResult::DOUBLE;
}

}  // namespace hwd
