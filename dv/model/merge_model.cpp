// ============================================================================
// merge_model.cpp  Held bytes seen by reads at the core port
// ============================================================================

#include "merge_model.h"

#include <cstdio>

namespace hwd {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", (unsigned long long)value);
  return text;
}

}  // namespace

size_t MergeModel::add_write(const AxiAx &ax, const std::vector<AxiW> &beats) {
  size_t index = writes_.size();
  writes_.push_back({ax, beats, NEVER, NEVER, NEVER});

  // Later beats of one burst win, as in a FIXED burst into one word.
  std::unordered_map<uint64_t, uint8_t> burst;
  for (int n = 0; n <= ax.len && size_t(n) < beats.size(); ++n) {
    uint64_t word  = beat_address(ax, n) & ~7ull;
    uint8_t  lanes = uint8_t(beats[size_t(n)].strb & beat_lanes(ax, n));
    for (int b = 0; b < 8; ++b)
      if (lanes >> b & 1) burst[word + uint64_t(b)] = uint8_t(beats[size_t(n)].data >> (8 * b));
  }
  for (const auto &kv : burst) bytes_[kv.first].push_back({index, kv.second});
  return index;
}

bool MergeModel::definite(const Write &w, uint64_t ar_cycle) const {
  if (w.last_w == NEVER || w.last_w >= ar_cycle) return false;
  if (w.acked != NEVER && w.acked < ar_cycle + uint64_t(skew_) + 3) return false;
  return true;
}

// ----------------------------------------------------------------------------
// One read
// ----------------------------------------------------------------------------
ReadVerdict MergeModel::check(const AxiAx &ar, uint64_t ar_cycle, const std::vector<SystemBeat> &system,
                              const std::vector<ReadBeat> &core) const {
  ReadVerdict v;
  size_t beats = size_t(ar.len) + 1;
  if (core.size() != beats) {
    v.errors.push_back("read " + to_string(ar) + " got " + std::to_string(core.size()) + " beats at the core");
    return v;
  }
  if (system.size() != beats) {
    v.errors.push_back("read " + to_string(ar) + " got " + std::to_string(system.size()) +
                       " beats at the system port");
    return v;
  }

  for (size_t n = 0; n < beats; ++n) {
    const ReadBeat   &seen = core[n];
    const SystemBeat &sys  = system[n];
    uint64_t word  = beat_address(ar, int(n)) & ~7ull;
    uint8_t  lanes = ar.size >= 3 ? 0xff : beat_lanes(ar, int(n));
    uint64_t want  = 0;
    uint8_t  wrong = 0;
    if (sys.resp != RESP_OKAY) v.error_beats++;

    for (int b = 0; b < 8; ++b) {
      if (!(lanes >> b & 1)) continue;
      uint8_t got = uint8_t(seen.data >> (8 * b));
      std::vector<uint8_t> allowed;
      bool settled = false, held = false;
      auto it = bytes_.find(word + uint64_t(b));
      if (it != bytes_.end()) {
        for (auto k = it->second.rbegin(); k != it->second.rend(); ++k) {
          const Write &w = writes_[k->write];
          if (w.address != NEVER && w.address > ar_cycle) continue;
          allowed.push_back(k->value);
          if (definite(writes_[k->write], ar_cycle)) {
            settled = held = true;
            break;
          }
        }
      }
      if (!settled) allowed.push_back(uint8_t(sys.data >> (8 * b)));
      bool ok = false;
      for (uint8_t a : allowed) ok |= a == got;
      if (!ok) wrong |= uint8_t(1u << b);
      want |= uint64_t(allowed.front()) << (8 * b);
      if (allowed.size() == 1) {
        v.definite_bytes++;
      } else {
        v.either_bytes++;
        if (got == allowed.front() && got != uint8_t(sys.data >> (8 * b))) v.either_newest++;
      }
      if (held) v.held_bytes++;
    }

    std::string where = "read " + to_string(ar) + " beat " + std::to_string(n) + " cycle " +
                        std::to_string(seen.cycle);
    if (wrong) {
      uint64_t mask = strobe_mask(wrong);
      v.errors.push_back(where + ": data " + hex(seen.data) + ", expected " + hex(want) + " in bytes " +
                         hex(mask));
    }
    if (seen.resp != sys.resp)
      v.errors.push_back(where + ": response " + std::to_string(seen.resp) + ", the system gave " +
                         std::to_string(sys.resp));
    if (seen.last != (n + 1 == beats)) v.errors.push_back(where + ": RLAST wrong");
    if ((wrong || seen.resp != sys.resp) && v.first_bad_cycle == NEVER) v.first_bad_cycle = seen.cycle;
  }
  return v;
}

void MergeModel::apply(MemoryImage &memory) const {
  for (const auto &w : writes_)
    for (int n = 0; n <= w.ax.len && size_t(n) < w.beats.size(); ++n) {
      uint64_t addr = beat_address(w.ax, n);
      if (decode_target(addr) != Target::MEMORY) continue;
      memory.write(addr & ~7ull, w.beats[size_t(n)].data, uint8_t(w.beats[size_t(n)].strb & beat_lanes(w.ax, n)));
    }
}

}  // namespace hwd
