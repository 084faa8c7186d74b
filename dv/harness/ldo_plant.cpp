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
  std::fill(core_low.begin(), core_low.end(), -1.0);
  std::fill(low.begin(), low.end(), -1.0);
  std::fill(ref_out_.begin(), ref_out_.end(), -1.0);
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
    out[c] = core_low[c] = low[c] = ref_out_[c] = rails[domain_of_core(c)];
    bypass_cycles[c] = 1 << 20;
  }
}

void LdoPlant::drive(PortSample& s) const {
  for (int c = 0; c < kNumCores; ++c) s.ldo_fault[c] = pin(c);
}

void LdoPlant::sense_rail(PortSample& s, const std::vector<int>& rails, const std::vector<double>& drop) {
  rail_coupled = true;
  for (int d = 0; d < kNumDomains; ++d) rail_drop[d] = drop[d];
  for (int c = 0; c < kNumCores; ++c) {
    const int d = domain_of_core(c);
    const bool short_of_rail = s.ldo_regulate[c] && s.ldo_vid[c] > rails[d] - rail_drop[d] - dropout;
    dropout_fault_[c] = fault_on_dropout && short_of_rail;
    s.ldo_fault[c] = pin(c);
  }
}

void LdoPlant::tick(const PortSample& s, const std::vector<int>& rail_before,
                    const std::vector<int>& rail_after) {
  for (int c = 0; c < kNumCores; ++c) {
    const int d = domain_of_core(c);
    const double drop = rail_drop[d];
    const double rail0 = rail_before[d] - drop;
    const double rail1 = rail_after[d] - drop;
    double start = out[c] < 0.0 ? rail0 : out[c];
    double end = start;
    // The same cycle on rails at the regulator's VID, for the per-core rule
    double ref_start = ref_out_[c] < 0.0 ? rail_before[d] : ref_out_[c];
    double ref_end = ref_start;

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
      // What the LDO makes counts as it is
      ref_start = start;
      ref_end = end;
    } else {
      // Bypass: reach the rail within the switch time
      dropout_fault_[c] = false;
      bypass_cycles[c] = std::min(bypass_cycles[c] + 1, 1 << 20);
      const int count = bypass_cycles[c];
      auto bypass_cycle = [&](double& from, double& to, double r0, double r1) {
        from = std::min(from, r0);
        if (switch_cycles == 0) {
          from = r0;
          to = r1;
        } else if (count >= switch_cycles) {
          to = r1;
        } else if (bypass == Bypass::Step) {
          to = std::min(from, r1);
        } else {
          to = std::min(from + (r0 - from) / (switch_cycles - count + 1), r1);
        }
      };
      bypass_cycle(start, end, rail0, rail1);
      bypass_cycle(ref_start, ref_end, rail_before[d], rail_after[d]);
    }

    core_low[c] = std::min(start, end);
    out[c] = end;
    low[c] = std::min(ref_start, ref_end);
    ref_out_[c] = ref_end;
    if (pulse_left_[c] > 0) --pulse_left_[c];
  }
}

}  // namespace wk
