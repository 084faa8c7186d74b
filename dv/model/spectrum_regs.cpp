// Spectrum region model
#include "spectrum_regs.h"

namespace wk {

namespace {

constexpr int kDecimStartDelay = 20;

}  // namespace

void SpectrumRegs::reset() {
  shadow_ = Settings();
  active_ = Settings();
  pending_ = false;
  commit_edge_ = 0;
  tag_ = 0;
  blocks_ = 0;
  samples_ = 0;

  // Reset is a decimator restart at R = 4 in the cycle before cycle 0
  next_strobe_ = -1 + kDecimStartDelay + active_.ratio;
  last_boundary_ = -1;
}

void SpectrumRegs::edge(int64_t cycle) {
  if (cycle != next_strobe_) return;
  next_strobe_ += active_.ratio;
  if (++samples_ < (1 << active_.block_log)) return;

  // Boundary edge, and the apply when the commit is far enough behind
  samples_ = 0;
  ++blocks_;
  last_boundary_ = cycle;
  if (!pending_ || cycle - commit_edge_ < kApplyLatency) return;
  const int old_ratio = active_.ratio;
  active_ = shadow_;
  pending_ = false;
  tag_ = (tag_ + 1) & 0xFF;
  if (active_.ratio != old_ratio) next_strobe_ = cycle + 1 + kDecimStartDelay + active_.ratio;
}

void SpectrumRegs::commit(int64_t cycle) {
  pending_ = true;
  commit_edge_ = cycle;
}

bool SpectrumRegs::entry_mapped(uint16_t offset, int base) {
  const int index = (offset - base) / 4;
  return index / 16 < kNumSites && index % 16 < kNumBins;
}

bool SpectrumRegs::write_error(uint16_t offset, uint32_t data) const {
  if (offset == 0x000) {
    const int block_log = data & 0xF;
    const int ratio = (data >> 8) & 0x7F;
    if (block_log < 6 || block_log > 12 || ratio < 4 || ratio > 64 || (ratio & 1)) return true;
    return pending_;
  }
  if (offset >= 0x400 && offset < 0x800) return !entry_mapped(offset, 0x400) || pending_;
  return true;
}

void SpectrumRegs::write(uint16_t offset, uint32_t data) {
  if (offset == 0x000) {
    shadow_.block_log = data & 0xF;
    shadow_.window = (data >> 4) & 1;
    shadow_.ratio = (data >> 8) & 0x7F;
  } else if (offset >= 0x400 && offset < 0x800) {
    const int index = (offset - 0x400) / 4;
    const int entry = (index / 16) * kNumBins + index % 16;
    shadow_.words[entry] = data & 0xFFFFFF;
    shadow_.enables[entry] = (data >> 31) & 1;
  }
}

uint32_t SpectrumRegs::ctrl_word(const Settings& s) {
  return static_cast<uint32_t>(s.block_log) | (s.window ? 1u << 4 : 0u) | (static_cast<uint32_t>(s.ratio) << 8);
}

uint32_t SpectrumRegs::read(uint16_t offset, bool* mapped, uint32_t* mask) const {
  *mapped = true;
  *mask = 0xFFFFFFFFu;
  switch (offset) {
    case 0x000: return ctrl_word(shadow_);
    case 0x004:
      if (tag_unsure_) *mask = 0x1;
      return (pending_ ? 1u : 0u) | (static_cast<uint32_t>(tag_) << 8);
    case 0x008: return ctrl_word(active_);
    case 0x00C: return blocks_;
  }
  if (offset >= 0x400 && offset < 0x800 && entry_mapped(offset, 0x400)) {
    const int index = (offset - 0x400) / 4;
    const int entry = (index / 16) * kNumBins + index % 16;
    return shadow_.words[entry] | (shadow_.enables[entry] ? 1u << 31 : 0u);
  }

  // Power words and their fields are checked by the spectrum scenarios, not predicted here
  if (offset >= 0x800 && offset < 0xC00 && entry_mapped(offset, 0x800)) {
    *mask = 0;
    return 0;
  }
  if (offset >= 0xC00 && offset < 0xC00 + 4 * kNumSites) {
    *mask = 0;
    return 0;
  }
  *mapped = false;
  return 0;
}

}  // namespace wk
