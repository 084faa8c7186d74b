// Per-core LDO plant
#include "ldo_plant.h"

#include <algorithm>

namespace wk {

void LdoRegs::write(const ApbResult& result) {
  // A write completing in the first reset cycle is lost to the reset at its end
  if (!result.write || result.error || result.aborted || result.in_reset) return;
  const uint32_t a = result.addr & 0xfffc;
  const uint32_t v = result.wdata;
  if (a == WK_PCU_LDO_CTRL) {
    enable = v & WK_PCU_LDO_CTRL_ENABLE;
    droop_level = static_cast<int>((v >> WK_PCU_LDO_CTRL_DROOP_LEVEL_SHIFT) & 3);
  }
  if (a == WK_PCU_LDO_HEADROOM) headroom = static_cast<int>(v & 0xff);
  if (a == WK_PCU_LDO_SWITCH) switch_time = static_cast<int>(v & 0xff);
  if (a == WK_PCU_LDO_VID_MIN) vid_min = static_cast<int>(v & 0xff);
  for (int c = 0; c < kNumCores; ++c) {
    if (a != WK_PCU_LDO_CORE(c)) continue;
    core_enable[c] = v & WK_PCU_LDO_CORE_ENABLE;
    trim[c] = static_cast<int>((v & WK_PCU_LDO_CORE_TRIM_MASK) >> WK_PCU_LDO_CORE_TRIM_SHIFT);
  }
}

LdoPlant::LdoPlant() {
  std::fill(out.begin(), out.end(), -1.0);
  std::fill(low.begin(), low.end(), -1.0);
  std::fill(bypass_cycles.begin(), bypass_cycles.end(), 1 << 20);
}

void LdoPlant::pulse(int core, int cycles) { pulse_left_[core] = std::max(pulse_left_[core], cycles); }

void LdoPlant::pulse(const std::vector<int>& cores, int cycles) {
  for (int core : cores) pulse(core, cycles);
}

void LdoPlant::hold(int core, bool high) { held_[core] = high; }

void LdoPlant::release_all() {
  std::fill(held_.begin(), held_.end(), false);
  std::fill(pulse_left_.begin(), pulse_left_.end(), 0);
}

void LdoPlant::settle(const std::vector<int>& rails) {
  for (int c = 0; c < kNumCores; ++c) {
    out[c] = low[c] = rails[c * kNumDomains / kNumCores];
    bypass_cycles[c] = 1 << 20;
  }
}

void LdoPlant::drive(PortSample& s) const {
  for (int c = 0; c < kNumCores; ++c) s.ldo_fault[c] = pin(c);
}

void LdoPlant::tick(const PortSample& s, const std::vector<int>& rail_before,
                    const std::vector<int>& rail_after) {
  for (int c = 0; c < kNumCores; ++c) {
    const int d = c * kNumDomains / kNumCores;
    const double rail0 = rail_before[d];
    const double rail1 = rail_after[d];
    double start = out[c] < 0.0 ? rail0 : out[c];
    double end = start;

    if (s.ldo_regulate[c]) {
      // Regulate toward the setpoint; the output sags at once to what the rail allows
      bypass_cycles[c] = 0;
      const double ceiling = rail0 - dropout;
      start = std::min(start, ceiling);
      if (s.ldo_fault[c]) start -= fault_sag;
      const double target = std::min<double>(s.ldo_vid[c], ceiling);
      end = target > start ? std::min(target, start + slew) : std::max(target, start - slew);
      end = std::min(end, rail1 - dropout);
      const bool short_of_rail = s.ldo_vid[c] > ceiling;
      if (short_of_rail) ++dropout_cycles;
      dropout_fault_[c] = fault_on_dropout && short_of_rail;
    } else {
      // Bypass: reach the rail within the switch time
      dropout_fault_[c] = false;
      start = std::min(start, rail0);
      bypass_cycles[c] = std::min(bypass_cycles[c] + 1, 1 << 20);
      const int count = bypass_cycles[c];
      if (switch_cycles == 0) {
        start = rail0;
        end = rail1;
      } else if (count >= switch_cycles) {
        end = rail1;
      } else if (bypass == Bypass::Step) {
        end = std::min(start, rail1);
      } else {
        end = std::min(start + (rail0 - start) / (switch_cycles - count + 1), rail1);
      }
    }

    low[c] = std::min(start, end);
    out[c] = end;
    if (pulse_left_[c] > 0) --pulse_left_[c];
  }
}

}  // namespace wk
