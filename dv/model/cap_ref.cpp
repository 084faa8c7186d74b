// Power and current capping reference model
#include "cap_ref.h"

#include <algorithm>

namespace wk {

namespace {

constexpr uint64_t kPeriod = 4000;
constexpr uint64_t kStepPhase = 72;  // edge s + 73 ends the cycle of phase 72
constexpr int64_t kErrorMax = (1 << 24) - 1;
constexpr int kFraction = 24;

// Reset values of the region
constexpr uint32_t kKpReset = 0x400;
constexpr uint32_t kKiReset[kLimiters] = {32605, 26606, 32605};
constexpr uint32_t kKiShiftReset[kLimiters] = {3, 13, 3};

}  // namespace

CapRef::CapRef() { reset(); }

void CapRef::reset() {
  Settings initial;
  for (int j = 0; j < kLimiters; ++j) {
    initial.kp[j] = kKpReset;
    initial.ki[j] = kKiReset[j];
    initial.ki_shift[j] = kKiShiftReset[j];
  }
  shadow_ = initial;
  active_ = initial;
  output_.fill(kBudgetMax);
  integral_.fill(0);
  share_enable_ = false;
  share_ = 0;
  stepped_.fill(0);
  restart_.fill(false);
  step_edge_ = 0;
  rewrite_due_ = false;
  steps_ = 0;
}

CapBudget CapRef::budget(uint32_t ceiling, bool trip) const {
  CapBudget out = local_budget(ceiling, trip);
  if (share_enable_ && share_ < out.budget) {
    out.budget = share_;
    out.binding = kBindShare;
  }
  return out;
}

CapBudget CapRef::local_budget(uint32_t ceiling, bool trip) const {
  CapBudget out;
  if (trip) {
    out.budget = std::min(active_.emergency, ceiling);
    out.binding = kBindTrip;
    return out;
  }
  out.budget = ceiling;
  for (int j = 0; j < kLimiters; ++j) {
    if (active_.enable[j] && !restart_[j]) out.budget = std::min(out.budget, output_[j]);
  }
  if (out.budget == ceiling) return out;
  for (int j = 0; j < kLimiters; ++j) {
    if (active_.enable[j] && !restart_[j] && output_[j] == out.budget) {
      out.binding = static_cast<uint8_t>(kBindShort + j);
      break;
    }
  }
  return out;
}

void CapRef::edge(uint64_t cycle, const std::array<uint32_t, kLimiters>& averages, uint32_t ceiling, bool trip) {
  // Restart a limiter enabled at the strobe edge before this one from the ceiling in force after that apply
  for (int j = 0; j < kLimiters; ++j) {
    if (!restart_[j]) continue;
    restart_[j] = false;
    output_[j] = ceiling;
    integral_[j] = static_cast<uint64_t>(ceiling) << kFraction;
  }

  // Rewrite the integrators one edge after the step
  if (rewrite_due_ && cycle == step_edge_ + 1) {
    rewrite_due_ = false;
    const CapBudget now = budget(ceiling, trip);
    const int64_t top = static_cast<int64_t>(ceiling) << kFraction;
    for (int j = 0; j < kLimiters; ++j) {
      const bool binding = !trip && active_.enable[j] && now.binding == kBindShort + j;
      if (binding) {
        integral_[j] = static_cast<uint64_t>(std::clamp<int64_t>(stepped_[j], 0, top));
      } else {
        integral_[j] = static_cast<uint64_t>(now.budget) << kFraction;
      }
    }
  }

  // Limiter step on the averages of the last closed period
  if (cycle % kPeriod == kStepPhase && cycle > kPeriod) {
    for (int j = 0; j < kLimiters; ++j) {
      int64_t error = static_cast<int64_t>(active_.limit[j]) * 256 - static_cast<int64_t>(averages[j]);
      error = std::clamp<int64_t>(error, -kErrorMax, kErrorMax);
      const uint64_t size = static_cast<uint64_t>(error < 0 ? -error : error);
      const int64_t proportional = static_cast<int64_t>(size * active_.kp[j]);
      const int64_t integral_step = static_cast<int64_t>((size * active_.ki[j]) >> active_.ki_shift[j]);
      const int64_t base = static_cast<int64_t>(integral_[j]);
      int64_t value;
      if (error >= 0) {
        stepped_[j] = base + integral_step;
        value = stepped_[j] + 256 * proportional;
      } else {
        stepped_[j] = base - integral_step;
        value = stepped_[j] - 256 * proportional;
      }
      const int64_t units = value >= 0 ? value >> kFraction : -((-value + (1ll << kFraction) - 1) >> kFraction);
      output_[j] = static_cast<uint32_t>(std::clamp<int64_t>(units, 0, kBudgetMax));
    }
    step_edge_ = cycle;
    rewrite_due_ = true;
    ++steps_;
  }
}

// Mark every ENABLE that the apply turns on
void CapRef::apply() {
  for (int j = 0; j < kLimiters; ++j) restart_[j] = !active_.enable[j] && shadow_.enable[j];
  active_ = shadow_;
}

bool CapRef::read(uint16_t offset, uint32_t ceiling, bool trip, uint32_t* value) const {
  if (offset < 0x30) {
    const int j = offset / 16;
    switch (offset & 0xF) {
      case 0x0: *value = shadow_.limit[j] | (shadow_.enable[j] ? 0x80000000u : 0u); return true;
      case 0x4: *value = shadow_.kp[j]; return true;
      case 0x8: *value = shadow_.ki[j] | (shadow_.ki_shift[j] << 16); return true;
      case 0xC: *value = output_[j]; return true;
    }
    return false;
  }
  if (offset >= 0x50 && offset < 0x5C) {
    *value = static_cast<uint32_t>(integral_[(offset - 0x50) / 4] >> kFraction) & kBudgetMax;
    return true;
  }
  if (offset == 0x40) {
    *value = shadow_.emergency;
    return true;
  }
  if (offset == 0x44) {
    const CapBudget now = budget(ceiling, trip);
    *value = now.budget | (static_cast<uint32_t>(now.binding) << 24);
    return true;
  }
  return false;
}

bool CapRef::writable(uint16_t offset) const { return (offset < 0x30 && (offset & 0xF) != 0xC) || offset == 0x40; }

void CapRef::write(uint16_t offset, uint32_t data) {
  if (offset == 0x40) {
    shadow_.emergency = data & kBudgetMax;
    return;
  }
  const int j = offset / 16;
  switch (offset & 0xF) {
    case 0x0:
      shadow_.limit[j] = data & kBudgetMax;
      shadow_.enable[j] = (data >> 31) & 1;
      break;
    case 0x4: shadow_.kp[j] = data & 0xFFFF; break;
    case 0x8:
      shadow_.ki[j] = data & 0xFFFF;
      shadow_.ki_shift[j] = (data >> 16) & 0x1F;
      break;
  }
}

}  // namespace wk
