// Reference of damping: token buckets and staggered throttle pulses
#include "damp_ref.h"

#include <algorithm>

namespace wk {

namespace {

// One bucket update; returns whether the bucket covers the current
bool take(uint32_t& credit, uint32_t rate, uint32_t depth, uint32_t current, bool enabled) {
  if (!enabled) {
    credit = depth;
    return true;
  }
  const uint64_t fill = std::min<uint64_t>(static_cast<uint64_t>(credit) + rate, depth);
  if (fill >= current) {
    credit = static_cast<uint32_t>(fill - current);
    return true;
  }
  credit = 0;
  return false;
}

}  // namespace

DampRef::DampRef() { reset(); }

void DampRef::reset() {
  enable_ = 0;
  length_ = 16;
  length_spread_ = 0x0F;
  delay_spread_ = 0x3F;
  for (auto& domain : sets_) domain.fill(Set());
  cores_.assign(kNumCores, Core());
  for (int c = 0; c < kNumCores; ++c) cores_[c].lfsr = static_cast<uint16_t>(0xACE1 ^ (257 * c));
  pulse_.assign(kNumCores, false);
  requests_ = pulses_started_ = 0;
}

uint16_t DampRef::lfsr_step(uint16_t v) {
  const uint16_t t = (v ^ (v >> 2) ^ (v >> 3) ^ (v >> 5)) & 1u;
  return static_cast<uint16_t>((v >> 1) | (t << 15));
}

void DampRef::edge(uint64_t cycle, const std::vector<uint16_t>& current, uint8_t tight) {
  for (int c = 0; c < kNumCores; ++c) {
    Core& k = cores_[c];
    const int d = domain_of_core(c);

    // Pulse seen by the throttle register at this edge
    pulse_[c] = k.armed && cycle >= k.first && cycle <= k.last;

    // Update with the estimate staged at the edge before
    bool request = false;
    if (k.stage.valid) {
      const Stage& g = k.stage;
      const bool main_ok = take(k.main, g.set.rate, g.set.depth, g.current, g.enable);
      const bool peak_ok = take(k.peak, g.set.peak_rate, g.set.peak_depth, g.current, g.enable);
      k.main_depth = g.set.depth;
      k.peak_depth = g.set.peak_depth;
      request = !main_ok || !peak_ok;
    }

    // A request arms an idle generator, which is idle again from the edge after the pulse's last cycle
    if (request) {
      ++requests_;
      if (!k.armed || cycle > k.last) {
        const uint32_t delay = (k.lfsr & 0xFFu) & delay_spread_;
        const uint32_t length = length_ + (((k.lfsr >> 8) & 0xFFu) & length_spread_);
        k.lfsr = lfsr_step(k.lfsr);
        if (length == 0) {
          k.armed = false;
        } else {
          k.armed = true;
          k.first = cycle + delay + 1;
          k.last = cycle + delay + length;
          ++pulses_started_;
        }
      }
    }

    // Stage this cycle's estimate with the settings in force
    k.stage.valid = true;
    k.stage.current = current[c];
    k.stage.enable = (enable_ >> d) & 1u;
    k.stage.set = sets_[d][(tight >> d) & 1u];
  }
}

bool DampRef::mapped(uint16_t offset) const {
  if (offset <= 0x008) return true;
  if (offset >= 0x100 && offset < 0x200) return (offset & 0xF) <= 0x8;
  return false;
}

bool DampRef::write_legal(uint16_t offset) const { return mapped(offset) && offset != 0x008; }

void DampRef::write(uint16_t offset, uint32_t data) {
  if (offset == 0x000) {
    enable_ = data & 0xFF;
  } else if (offset == 0x004) {
    length_ = data & 0xFF;
    length_spread_ = (data >> 8) & 0xFF;
    delay_spread_ = (data >> 16) & 0xFF;
  } else if (offset >= 0x100 && offset < 0x200) {
    Set& set = sets_[(offset - 0x100) / 32][((offset - 0x100) / 16) & 1];
    switch (offset & 0xF) {
      case 0x0:
        set.rate = data & 0x3FF;
        set.peak_rate = (data >> 16) & 0x3FF;
        break;
      case 0x4: set.depth = data & 0xFFFFF; break;
      case 0x8: set.peak_depth = data & 0xFFFFF; break;
    }
  }
}

uint32_t DampRef::read(uint16_t offset, uint8_t tight) const {
  if (offset == 0x000) return enable_;
  if (offset == 0x004) return length_ | (length_spread_ << 8) | (delay_spread_ << 16);
  if (offset == 0x008) return tight;
  if (offset >= 0x100 && offset < 0x200) {
    const Set& set = sets_[(offset - 0x100) / 32][((offset - 0x100) / 16) & 1];
    switch (offset & 0xF) {
      case 0x0: return set.rate | (set.peak_rate << 16);
      case 0x4: return set.depth;
      case 0x8: return set.peak_depth;
    }
  }
  return 0;
}

}  // namespace wk
