// Reference of per-core LDO control
#include "ldo_ref.h"

#include <algorithm>

namespace wk {

namespace {

// Register offsets of the LDO region
constexpr uint16_t kCtrl = 0x000;
constexpr uint16_t kHeadroom = 0x004;
constexpr uint16_t kSwitch = 0x008;
constexpr uint16_t kVidMin = 0x00C;
constexpr uint16_t kFault = 0x010;
constexpr uint16_t kFaultHigh = 0x014;
constexpr uint16_t kHeldVid = 0x020;
constexpr uint16_t kCore = 0x100;
constexpr uint16_t kCoreState = 0x200;

}  // namespace

LdoRef::LdoRef() { reset(); }

void LdoRef::reset() {
  enable_ = false;
  droop_level_ = headroom_ = switch_time_ = vid_min_ = 0;
  core_enable_.assign(kNumCores, false);
  trim_.assign(kNumCores, 0);
  lanes_.assign(kNumCores, Lane());
  pending_.assign(kNumCores, false);
  fault_edges_.assign(kNumCores, false);
  any_fault_edge_ = false;
  event_core_ = -1;
}

int LdoRef::held_vid(int domain) const {
  int held = kHeldNone;
  for (int core = 0; core < kNumCores; ++core)
    if (domain_of_core(core) == domain) held = std::min<int>(held, lanes_[core].held);
  return held;
}

int LdoRef::trim_in_force(int core) const {
  const Lane& k = lanes_[core];
  if (k.regulate) return k.trim_used;
  if (k.ever_regulated && k.bypass_cycles <= static_cast<uint32_t>(switch_time_)) return k.trim_last;
  return 0;
}

bool LdoRef::exempt(int core) const {
  const Lane& k = lanes_[core];
  return k.rise[0] || k.rise[1] || k.stall;
}

void LdoRef::edge(const Inputs& in) {
  any_fault_edge_ = false;
  event_core_ = -1;

  // Load the lowest pending core before this edge's faults join
  if (in.event_ready) {
    for (int core = 0; core < kNumCores; ++core) {
      if (!pending_[core]) continue;
      pending_[core] = false;
      event_core_ = core;
      ++events_loaded_;
      break;
    }
  }

  for (int core = 0; core < kNumCores; ++core) {
    Lane& k = lanes_[core];
    const int d = domain_of_core(core);
    const int nominal = in.nominal[d];
    const int trim = trim_[core];
    const bool y = k.sync[1];

    // Terms from the values before the edge
    const int setpoint = std::max(vid_min_, std::max(0, nominal - trim));
    const bool headroom_ok = setpoint + headroom_ <= nominal;
    const bool allow = enable_ && core_enable_[core] && headroom_ok && in.ready[d] && !k.fault && !y;
    const bool droop_ok = droop_level_ == 0 || in.level[d] < droop_level_;
    const bool served = k.bypass >= switch_time_;

    // Rules 1 to 6
    const bool regulate = allow && droop_ok && (k.regulate ? setpoint <= k.setpoint : served);
    const bool fault = y || (k.fault && !in.clear[core]);
    const bool fault_edge = fault && !k.fault;
    k.setpoint = static_cast<uint8_t>(setpoint);
    k.bypass = regulate ? 0 : static_cast<uint8_t>(std::min<int>(k.bypass + 1, kBypassMax));
    if (regulate) k.held = static_cast<uint8_t>(nominal);
    else k.held = served ? kHeldNone : static_cast<uint8_t>(std::min<int>(k.held, nominal));
    k.stall = !served && (fault_edge || k.stall);
    k.fault = fault;
    k.regulate = regulate;

    // Trim in force for the invariant
    if (regulate) {
      k.trim_used = trim;
      k.trim_last = trim;
      k.bypass_cycles = 0;
      k.ever_regulated = true;
    } else if (k.bypass_cycles < UINT32_MAX) {
      ++k.bypass_cycles;
    }

    // Synchronizer and the pin's rises
    const bool pin = in.pin[core];
    k.rise[1] = k.rise[0];
    k.rise[0] = pin && !k.pin;
    k.pin = pin;
    k.sync[1] = k.sync[0];
    k.sync[0] = pin;

    fault_edges_[core] = fault_edge;
    if (fault_edge) {
      pending_[core] = true;
      any_fault_edge_ = true;
      ++fault_edge_count_;
    }
  }
}

bool LdoRef::mapped(uint16_t offset) const {
  switch (offset) {
    case kCtrl:
    case kHeadroom:
    case kSwitch:
    case kVidMin:
    case kFault:
      return true;
    case kFaultHigh:
      return kNumCores == 64;
  }
  if (offset >= kHeldVid && offset < kHeldVid + 4 * kNumDomains) return (offset & 3) == 0;
  if (offset >= kCore && offset < kCore + 4 * kNumCores) return (offset & 3) == 0;
  if (offset >= kCoreState && offset < kCoreState + 4 * kNumCores) return (offset & 3) == 0;
  return false;
}

bool LdoRef::write_legal(uint16_t offset) const {
  if (!mapped(offset)) return false;
  if (offset >= kHeldVid && offset < kHeldVid + 4 * kNumDomains) return false;
  if (offset >= kCoreState) return false;
  return true;
}

void LdoRef::clear_bits(uint16_t offset, uint32_t data, std::vector<bool>* clear) {
  if (offset != kFault && offset != kFaultHigh) return;
  const int first = offset == kFault ? 0 : 32;
  for (int bit = 0; bit < 32; ++bit)
    if (((data >> bit) & 1) && first + bit < kNumCores) (*clear)[first + bit] = true;
}

void LdoRef::write(uint16_t offset, uint32_t data) {
  switch (offset) {
    case kCtrl:
      enable_ = data & 1;
      droop_level_ = (data >> 8) & 3;
      return;
    case kHeadroom:
      headroom_ = data & 0xFF;
      return;
    case kSwitch:
      switch_time_ = data & 0xFF;
      return;
    case kVidMin:
      vid_min_ = data & 0xFF;
      return;
  }
  if (offset >= kCore && offset < kCore + 4 * kNumCores) {
    const int core = (offset - kCore) / 4;
    core_enable_[core] = data & 1;
    trim_[core] = (data >> 8) & 0x3F;
  }
}

uint32_t LdoRef::read(uint16_t offset) const {
  auto fault_word = [&](int first) {
    uint32_t bits = 0;
    for (int bit = 0; bit < 32 && first + bit < kNumCores; ++bit)
      if (lanes_[first + bit].fault) bits |= 1u << bit;
    return bits;
  };

  switch (offset) {
    case kCtrl: return (enable_ ? 1u : 0u) | (static_cast<uint32_t>(droop_level_) << 8);
    case kHeadroom: return static_cast<uint32_t>(headroom_);
    case kSwitch: return static_cast<uint32_t>(switch_time_);
    case kVidMin: return static_cast<uint32_t>(vid_min_);
    case kFault: return fault_word(0);
    case kFaultHigh: return fault_word(32);
  }
  if (offset >= kHeldVid && offset < kHeldVid + 4 * kNumDomains)
    return static_cast<uint32_t>(held_vid((offset - kHeldVid) / 4));
  if (offset >= kCore && offset < kCore + 4 * kNumCores) {
    const int core = (offset - kCore) / 4;
    return (core_enable_[core] ? 1u : 0u) | (static_cast<uint32_t>(trim_[core]) << 8);
  }
  if (offset >= kCoreState && offset < kCoreState + 4 * kNumCores) {
    const int core = (offset - kCoreState) / 4;
    const Lane& k = lanes_[core];
    return k.setpoint | (k.regulate ? 1u << 8 : 0u) | (k.fault ? 1u << 9 : 0u) |
           (switch_served(core) ? 1u << 10 : 0u) | (static_cast<uint32_t>(k.held) << 16);
  }
  return 0;
}

}  // namespace wk
